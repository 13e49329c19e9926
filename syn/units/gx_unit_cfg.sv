// Layout top of the configuration unit of the large build
module gx_unit_cfg
  import gx_pkg::*;
#(
    localparam gx_cfg_t Cfg = GxCfgLarge,
    localparam int unsigned NumNodes = gx_num_nodes(Cfg),
    localparam int unsigned NumRegions = Cfg.NumRegions,
    localparam int unsigned NumErrSources = 2 * NumNodes
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    apb_psel,
    input  logic                                                    apb_penable,
    input  logic                                                    apb_pwrite,
    input  logic       [                  11:0]                     apb_paddr,
    input  logic       [                  31:0]                     apb_pwdata,
    input  logic       [                   3:0]                     apb_pstrb,
    output logic       [                  31:0]                     apb_prdata,
    output logic                                                    apb_pready,
    output logic                                                    apb_pslverr,
    output logic                                                    irq,
    output gx_region_t [        NumRegions-1:0]                     regions,
    output logic       [          NumNodes-1:0][      NumPorts-1:0] anchor_en,
    output logic       [AnchorTimeoutWidth-1:0]                     anchor_timeout,
    output logic       [          NumNodes-1:0][               3:0] qos_thresh,
    output logic       [          NumNodes-1:0][              10:0] qos_rate,
    output logic       [          NumNodes-1:0][               9:0] qos_depth,
    input  gx_err_t    [     NumErrSources-1:0]                     err_events,
    input  logic       [          NumNodes-1:0][               1:0] err_unknown,
    input  logic       [          NumNodes-1:0]                     lat_valid,
    input  logic       [          NumNodes-1:0]                     lat_crit,
    input  logic       [          NumNodes-1:0]                     lat_response,
    input  logic       [          NumNodes-1:0][     NodeWidth-1:0] lat_source,
    input  logic       [          NumNodes-1:0][TimestampWidth-1:0] lat_cycles
);

  gx_cfg_regs #(
      .Cfg(Cfg)
  ) u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .irq           (irq),
      .regions       (regions),
      .anchor_en     (anchor_en),
      .anchor_timeout(anchor_timeout),
      .qos_thresh    (qos_thresh),
      .qos_rate      (qos_rate),
      .qos_depth     (qos_depth),
      .err_events    (err_events),
      .err_unknown   (err_unknown),
      .lat_valid     (lat_valid),
      .lat_crit      (lat_crit),
      .lat_response  (lat_response),
      .lat_source    (lat_source),
      .lat_cycles    (lat_cycles)
  );

endmodule
