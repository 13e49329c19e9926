// 5x5 crossbar from the switch traversal registers to the output ports
module gx_crossbar
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  gx_flit_ctl_t [NumPorts-1:0]                   sw_ctl,
  input  logic         [NumPorts-1:0][PayloadWidth-1:0] sw_payload,
  input  gx_port_e     [NumPorts-1:0]                   sw_port,
  output gx_flit_ctl_t [NumPorts-1:0]                   xbar_ctl,
  output logic         [NumPorts-1:0][PayloadWidth-1:0] xbar_payload
);

  logic [NumPorts-1:0][NumPorts-1:0] select;

  // One-hot selects, [output][input]
  for (genvar out_port = 0; out_port < NumPorts; out_port++) begin : g_select
    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
      assign select[out_port][in_port] = sw_ctl[in_port].valid
                                         && (sw_port[in_port] == gx_port_e'(out_port));
    end
  end

  // AND-OR multiplexers
  always_comb begin
    xbar_ctl     = '0;
    xbar_payload = '0;
    for (int out_port = 0; out_port < NumPorts; out_port++) begin
      for (int in_port = 0; in_port < NumPorts; in_port++) begin
        xbar_ctl[out_port] |= sw_ctl[in_port] & {$bits(gx_flit_ctl_t) {select[out_port][in_port]}};
        xbar_payload[out_port] |= sw_payload[in_port] & {PayloadWidth{select[out_port][in_port]}};
      end
    end
  end

endmodule
