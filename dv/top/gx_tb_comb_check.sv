// Combinational paths from the inputs of gx_noc to its outputs, probed between clock edges
module gx_tb_comb_check
  import gx_pkg::*;
  import gx_axi_pkg::*;
  import gx_tb_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmallSameClk
) (
  input logic clk
);

  localparam int Nodes = Cfg.MeshX * Cfg.MeshY;

  // Input groups: AXI members per node, APB signals, then resets
  localparam int ReqFields = 8;
  localparam int RspFields = 7;
  localparam int ApbInputs = 7;
  localparam int FirstRsp = Nodes * ReqFields;
  localparam int FirstApb = FirstRsp + Nodes * RspFields;
  localparam int FirstReset = FirstApb + ApbInputs;
  localparam int Groups = FirstReset + 1 + 2 * Nodes;

  // Output fields: initiator responses, target requests, then APB and irq
  localparam int InitOutFields = 7;
  localparam int TgtOutFields = 8;
  localparam int FirstTgtOut = Nodes * InitOutFields;
  localparam int FirstApbOut = FirstTgtOut + Nodes * TgtOutFields;
  localparam int OutFields = FirstApbOut + 4;

  // Probe steps, in ns after the rising edge. The drivers change their values at the edge and the
  // reset tasks up to 0.1 ns after it, and the whole probe ends well before the falling edge.
  localparam real Start = 0.15;
  localparam real Step = 0.001;
  localparam int MaxScans = 40;

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } apb_in_t;

  typedef struct packed {
    gx_axi_req512_t [Nodes-1:0] init_req;
    gx_axi_rsp512_t [Nodes-1:0] tgt_rsp;
    apb_in_t apb;
    logic rst_n;
    logic [Nodes-1:0] init_rst_n;
    logic [Nodes-1:0] tgt_rst_n;
  } inputs_t;

  typedef struct packed {
    gx_axi_rsp512_t [Nodes-1:0] init_rsp;
    gx_axi_req512_t [Nodes-1:0] tgt_req;
    logic [31:0] prdata;
    logic pready;
    logic pslverr;
    logic irq;
  } outputs_t;

  // Driver values, and the noise and its mask for each input
  gx_axi_req512_t [Nodes-1:0] drive_init_req;
  gx_axi_rsp512_t [Nodes-1:0] drive_tgt_rsp;
  gx_axi_req512_t             req_noise [Nodes];
  gx_axi_req512_t             req_mask  [Nodes];
  gx_axi_rsp512_t             rsp_noise [Nodes];
  gx_axi_rsp512_t             rsp_mask  [Nodes];
  apb_in_t                    apb_noise;
  apb_in_t                    apb_mask;
  logic                       rst_raise;
  logic [Nodes-1:0]           init_rst_raise;
  logic [Nodes-1:0]           tgt_rst_raise;

  // Results
  longint windows;
  longint compared;
  longint skipped;
  longint disturbed;
  longint mesh_reset_windows;
  longint init_reset_windows;
  longint tgt_reset_windows;
  int     scans;
  longint bad_cycles[OutFields];
  bit     path[OutFields][Groups];
  bit     unresolved[OutFields];
  int     offenders;
  bit     enabled;

  // Forced DUT inputs, equal to their drivers while every mask is zero
  for (genvar n = 0; n < Nodes; n++) begin : g_node
    assign drive_init_req[n] = gx_noc_tb.g_node[n].u_manager.req;
    assign drive_tgt_rsp[n] = gx_noc_tb.g_node[n].u_subordinate.rsp;

    initial begin
      req_mask[n] = '0;
      req_noise[n] = '0;
      rsp_mask[n] = '0;
      rsp_noise[n] = '0;
      force gx_noc_tb.dut.init_req[n] = (drive_init_req[n] & ~req_mask[n]) | (req_noise[n] & req_mask[n]);
      force gx_noc_tb.dut.tgt_rsp[n] = (drive_tgt_rsp[n] & ~rsp_mask[n]) | (rsp_noise[n] & rsp_mask[n]);
    end
  end

  initial begin
    apb_mask = '0;
    apb_noise = '0;
    rst_raise = 1'b0;
    init_rst_raise = '0;
    tgt_rst_raise = '0;
    force gx_noc_tb.dut.apb_psel = (gx_noc_tb.apb_psel & ~apb_mask.psel) | (apb_noise.psel & apb_mask.psel);
    force gx_noc_tb.dut.apb_penable = (gx_noc_tb.apb_penable & ~apb_mask.penable)
                                      | (apb_noise.penable & apb_mask.penable);
    force gx_noc_tb.dut.apb_pwrite = (gx_noc_tb.apb_pwrite & ~apb_mask.pwrite)
                                     | (apb_noise.pwrite & apb_mask.pwrite);
    force gx_noc_tb.dut.apb_paddr = (gx_noc_tb.apb_paddr & ~apb_mask.paddr) | (apb_noise.paddr & apb_mask.paddr);
    force gx_noc_tb.dut.apb_pwdata = (gx_noc_tb.apb_pwdata & ~apb_mask.pwdata)
                                     | (apb_noise.pwdata & apb_mask.pwdata);
    force gx_noc_tb.dut.apb_pstrb = (gx_noc_tb.apb_pstrb & ~apb_mask.pstrb) | (apb_noise.pstrb & apb_mask.pstrb);
    force gx_noc_tb.dut.apb_pprot = (gx_noc_tb.apb_pprot & ~apb_mask.pprot) | (apb_noise.pprot & apb_mask.pprot);
    force gx_noc_tb.dut.rst_n = gx_noc_tb.rst_n | rst_raise;
    force gx_noc_tb.dut.init_rst_n = gx_noc_tb.init_rst_n | init_rst_raise;
    force gx_noc_tb.dut.tgt_rst_n = gx_noc_tb.tgt_rst_n | tgt_rst_raise;
  end

  // Sampling

  function automatic inputs_t real_inputs();
    inputs_t value;
    value.init_req = drive_init_req;
    value.tgt_rsp = drive_tgt_rsp;
    value.apb = '{psel: gx_noc_tb.apb_psel, penable: gx_noc_tb.apb_penable,
                  pwrite: gx_noc_tb.apb_pwrite, paddr: gx_noc_tb.apb_paddr,
                  pwdata: gx_noc_tb.apb_pwdata, pstrb: gx_noc_tb.apb_pstrb,
                  pprot: gx_noc_tb.apb_pprot};
    value.rst_n = gx_noc_tb.rst_n;
    value.init_rst_n = gx_noc_tb.init_rst_n;
    value.tgt_rst_n = gx_noc_tb.tgt_rst_n;
    return value;
  endfunction

  function automatic outputs_t outputs();
    outputs_t value;
    value.init_rsp = gx_noc_tb.dut.init_rsp;
    value.tgt_req = gx_noc_tb.dut.tgt_req;
    value.prdata = gx_noc_tb.dut.apb_prdata;
    value.pready = gx_noc_tb.dut.apb_pready;
    value.pslverr = gx_noc_tb.dut.apb_pslverr;
    value.irq = gx_noc_tb.dut.irq;
    return value;
  endfunction

  // One output field of a sample, as a vector wide enough for any of them
  function automatic logic [599:0] field(outputs_t value, int index);
    int node;
    if (index < FirstTgtOut) begin
      node = index / InitOutFields;
      case (index % InitOutFields)
        0: return 600'(value.init_rsp[node].aw_ready);
        1: return 600'(value.init_rsp[node].w_ready);
        2: return 600'(value.init_rsp[node].b_valid);
        3: return 600'(value.init_rsp[node].b);
        4: return 600'(value.init_rsp[node].ar_ready);
        5: return 600'(value.init_rsp[node].r_valid);
        default: return 600'(value.init_rsp[node].r);
      endcase
    end
    if (index < FirstApbOut) begin
      node = (index - FirstTgtOut) / TgtOutFields;
      case ((index - FirstTgtOut) % TgtOutFields)
        0: return 600'(value.tgt_req[node].aw);
        1: return 600'(value.tgt_req[node].aw_valid);
        2: return 600'(value.tgt_req[node].w);
        3: return 600'(value.tgt_req[node].w_valid);
        4: return 600'(value.tgt_req[node].b_ready);
        5: return 600'(value.tgt_req[node].ar);
        6: return 600'(value.tgt_req[node].ar_valid);
        default: return 600'(value.tgt_req[node].r_ready);
      endcase
    end
    case (index - FirstApbOut)
      0: return 600'(value.prdata);
      1: return 600'(value.pready);
      2: return 600'(value.pslverr);
      default: return 600'(value.irq);
    endcase
  endfunction

  // Names

  function automatic string output_name(int index);
    string init_names[InitOutFields] = '{"aw_ready", "w_ready", "b_valid", "b", "ar_ready",
                                         "r_valid", "r"};
    string tgt_names[TgtOutFields] = '{"aw", "aw_valid", "w", "w_valid", "b_ready", "ar",
                                       "ar_valid", "r_ready"};
    string apb_names[4] = '{"apb_prdata", "apb_pready", "apb_pslverr", "irq"};
    if (index < FirstTgtOut) begin
      return $sformatf("init_rsp[%0d].%s", index / InitOutFields, init_names[index % InitOutFields]);
    end
    if (index < FirstApbOut) begin
      return $sformatf("tgt_req[%0d].%s", (index - FirstTgtOut) / TgtOutFields,
                       tgt_names[(index - FirstTgtOut) % TgtOutFields]);
    end
    return apb_names[index - FirstApbOut];
  endfunction

  function automatic string input_name(int group);
    string req_names[ReqFields] = '{"aw", "aw_valid", "w", "w_valid", "b_ready", "ar", "ar_valid",
                                    "r_ready"};
    string rsp_names[RspFields] = '{"aw_ready", "w_ready", "b_valid", "b", "ar_ready", "r_valid",
                                    "r"};
    string apb_names[ApbInputs] = '{"apb_psel", "apb_penable", "apb_pwrite", "apb_paddr",
                                    "apb_pwdata", "apb_pstrb", "apb_pprot"};
    if (group < FirstRsp) return $sformatf("init_req[%0d].%s", group / ReqFields, req_names[group % ReqFields]);
    if (group < FirstApb) begin
      return $sformatf("tgt_rsp[%0d].%s", (group - FirstRsp) / RspFields,
                       rsp_names[(group - FirstRsp) % RspFields]);
    end
    if (group < FirstReset) return apb_names[group - FirstApb];
    if (group == FirstReset) return "rst_n";
    if (group < FirstReset + 1 + Nodes) return $sformatf("init_rst_n[%0d]", group - FirstReset - 1);
    return $sformatf("tgt_rst_n[%0d]", group - FirstReset - 1 - Nodes);
  endfunction

  // Masks

  function automatic gx_axi_req512_t req_member(int index);
    gx_axi_req512_t mask;
    mask = '0;
    case (index)
      0: mask.aw = '1;
      1: mask.aw_valid = 1'b1;
      2: mask.w = '1;
      3: mask.w_valid = 1'b1;
      4: mask.b_ready = 1'b1;
      5: mask.ar = '1;
      6: mask.ar_valid = 1'b1;
      default: mask.r_ready = 1'b1;
    endcase
    return mask;
  endfunction

  function automatic gx_axi_rsp512_t rsp_member(int index);
    gx_axi_rsp512_t mask;
    mask = '0;
    case (index)
      0: mask.aw_ready = 1'b1;
      1: mask.w_ready = 1'b1;
      2: mask.b_valid = 1'b1;
      3: mask.b = '1;
      4: mask.ar_ready = 1'b1;
      5: mask.r_valid = 1'b1;
      default: mask.r = '1;
    endcase
    return mask;
  endfunction

  function automatic apb_in_t apb_member(int index);
    apb_in_t mask;
    mask = '0;
    case (index)
      0: mask.psel = 1'b1;
      1: mask.penable = 1'b1;
      2: mask.pwrite = 1'b1;
      3: mask.paddr = '1;
      4: mask.pwdata = '1;
      5: mask.pstrb = '1;
      default: mask.pprot = '1;
    endcase
    return mask;
  endfunction

  function automatic void clear_masks();
    for (int n = 0; n < Nodes; n++) begin
      req_mask[n] = '0;
      rsp_mask[n] = '0;
    end
    apb_mask = '0;
    rst_raise = 1'b0;
    init_rst_raise = '0;
    tgt_rst_raise = '0;
  endfunction

  // A reset is only raised, and only while it is asserted. Lowering one would clear state with no
  // clock edge, and raising it for a moment moves no register.
  function automatic bit can_drive(int group, inputs_t now);
    if (group < FirstReset) return 1;
    if (group == FirstReset) return !now.rst_n;
    if (group < FirstReset + 1 + Nodes) return !now.init_rst_n[group - FirstReset - 1];
    return !now.tgt_rst_n[group - FirstReset - 1 - Nodes];
  endfunction

  function automatic void set_mask(int group, inputs_t now);
    if (group < FirstRsp) begin
      req_mask[group / ReqFields] = req_member(group % ReqFields);
    end else if (group < FirstApb) begin
      rsp_mask[(group - FirstRsp) / RspFields] = rsp_member((group - FirstRsp) % RspFields);
    end else if (group < FirstReset) begin
      apb_mask = apb_member(group - FirstApb);
    end else if (group == FirstReset) begin
      rst_raise = !now.rst_n;
    end else if (group < FirstReset + 1 + Nodes) begin
      init_rst_raise[group - FirstReset - 1] = !now.init_rst_n[group - FirstReset - 1];
    end else begin
      tgt_rst_raise[group - FirstReset - 1 - Nodes] = !now.tgt_rst_n[group - FirstReset - 1 - Nodes];
    end
  endfunction

  function automatic void set_all_masks(inputs_t now);
    for (int n = 0; n < Nodes; n++) begin
      req_mask[n] = '1;
      rsp_mask[n] = '1;
    end
    apb_mask = '1;
    rst_raise = !now.rst_n;
    init_rst_raise = ~now.init_rst_n;
    tgt_rst_raise = ~now.tgt_rst_n;
  endfunction

  // Noise: every bit inverted in one window, random bits in the next
  function automatic void draw_noise(inputs_t now, bit invert);
    logic [$bits(gx_axi_req512_t)-1:0] req_bits;
    logic [$bits(gx_axi_rsp512_t)-1:0] rsp_bits;
    logic [$bits(apb_in_t)-1:0] apb_bits;
    for (int n = 0; n < Nodes; n++) begin
      for (int bit_index = 0; bit_index < $bits(req_bits); bit_index += 32) req_bits[bit_index+:32] = $urandom();
      for (int bit_index = 0; bit_index < $bits(rsp_bits); bit_index += 32) rsp_bits[bit_index+:32] = $urandom();
      req_noise[n] = invert ? ~now.init_req[n] : gx_axi_req512_t'(req_bits);
      rsp_noise[n] = invert ? ~now.tgt_rsp[n] : gx_axi_rsp512_t'(rsp_bits);
    end
    for (int bit_index = 0; bit_index < $bits(apb_bits); bit_index += 32) apb_bits[bit_index+:32] = $urandom();
    apb_noise = invert ? ~now.apb : apb_in_t'(apb_bits);
  endfunction

  // One probe. We force every input to noise, sample the outputs, hand the inputs back to their
  // drivers and sample again. No edge falls inside, so the noise is never clocked in, and an
  // output that moved has a path from an input with no register in it.

  function automatic void note_path(int index, int group);
    if (path[index][group]) return;
    path[index][group] = 1;
    $display("combinational path: %s follows %s (mesh cycle %0d)", output_name(index),
             input_name(group), mesh_cycle);
  endfunction

  task automatic scan_inputs(inputs_t now, outputs_t settled, bit moved[OutFields]);
    outputs_t probe;
    bit found[OutFields];
    scans++;
    foreach (found[index]) found[index] = 0;
    for (int group = 0; group < Groups; group++) begin
      if (!can_drive(group, now)) continue;
      set_mask(group, now);
      #(Step);
      probe = outputs();
      clear_masks();
      #(Step);
      for (int index = 0; index < OutFields; index++) begin
        if (moved[index] && field(probe, index) != field(settled, index)) begin
          note_path(index, group);
          found[index] = 1;
        end
      end
    end
    for (int index = 0; index < OutFields; index++) begin
      if (moved[index] && !found[index] && !unresolved[index]) begin
        unresolved[index] = 1;
        $display("combinational path: %s moves only with several inputs driven at once (mesh cycle %0d)",
                 output_name(index), mesh_cycle);
      end
    end
  endtask

  task automatic probe_window();
    inputs_t at_start;
    inputs_t at_end;
    outputs_t settled;
    outputs_t noisy;
    outputs_t back;
    bit moved[OutFields];
    bit any_new;
    bit any_moved;

    at_start = real_inputs();
    settled = outputs();
    draw_noise(at_start, windows[0]);
    windows++;
    set_all_masks(at_start);
    #(Step);
    noisy = outputs();
    clear_masks();
    #(Step);
    back = outputs();
    at_end = real_inputs();

    // A driver or a reset that moved inside the window spoils it
    if (at_end != at_start) begin
      skipped++;
      return;
    end
    compared++;
    if (!at_start.rst_n) mesh_reset_windows++;
    if (at_start.init_rst_n != '1) init_reset_windows++;
    if (at_start.tgt_rst_n != '1) tgt_reset_windows++;

    if (back != settled) begin
      disturbed++;
      for (int index = 0; index < OutFields; index++) begin
        if (field(back, index) != field(settled, index)) begin
          late_fail("inputs disturbed state", $sformatf("%s changed after noise on the inputs was removed, with no clock edge",
                                                        output_name(index)));
        end
      end
    end

    any_new = 0;
    any_moved = 0;
    for (int index = 0; index < OutFields; index++) begin
      moved[index] = field(noisy, index) != field(back, index);
      if (!moved[index]) continue;
      any_moved = 1;
      bad_cycles[index]++;
      if (bad_cycles[index] == 1) begin
        offenders++;
        any_new = 1;
        late_fail("combinational path", $sformatf("%s moved with noise on the inputs", output_name(index)));
      end
    end
    if (any_moved && (any_new || scans < MaxScans)) scan_inputs(at_start, back, moved);
  endtask

  initial begin
    windows = 0;
    compared = 0;
    skipped = 0;
    disturbed = 0;
    mesh_reset_windows = 0;
    init_reset_windows = 0;
    tgt_reset_windows = 0;
    scans = 0;
    offenders = 0;
    enabled = 1;
    foreach (bad_cycles[index]) bad_cycles[index] = 0;
    foreach (unresolved[index]) unresolved[index] = 0;
    foreach (path[index, group]) path[index][group] = 0;
    forever begin
      @(posedge clk);
      #(Start);
      if (enabled) probe_window();
    end
  end

  // Summary, one line per output that moved
  function automatic void report();
    $display("combinational check: %0d windows, %0d compared, %0d skipped for a driver or reset that moved, %0d with outputs disturbed; compared in reset: mesh %0d, initiator %0d, target %0d; %0d input scans",
             windows, compared, skipped, disturbed, mesh_reset_windows, init_reset_windows,
             tgt_reset_windows, scans);
    for (int index = 0; index < OutFields; index++) begin
      string text;
      if (bad_cycles[index] == 0) continue;
      text = "";
      for (int group = 0; group < Groups; group++) if (path[index][group]) text = {text, " ", input_name(group)};
      if (unresolved[index]) text = {text, " (and several inputs together)"};
      $display("combinational output %s: moved in %0d of %0d windows, from%s", output_name(index),
               bad_cycles[index], compared, text);
    end
    $display("combinational check: %0d of %0d outputs moved with the inputs", offenders, OutFields);
  endfunction

endmodule
