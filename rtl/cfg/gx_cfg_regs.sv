// APB4 register block of the configuration unit
//
// Every APB input is registered as it arrives, and an access starts from the
// registered setup phase (or from a registered access phase with no setup
// seen, as after a reset). The address is decoded in that first cycle into
// registers, and in the second a read picks its value from them and a write
// commits. PREADY, PRDATA and PSLVERR follow from registers in the third
// cycle, in which each node's copy of a written setting takes the new value.
// Settings leave from registers, and the error log lives in gx_cfg_err.
module gx_cfg_regs
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned NumRegions = Cfg.NumRegions,
  localparam int unsigned NumErrSources = 2 * NumNodes
) (
  input  logic                                                    clk,
  input  logic                                                    rst_n,
  // APB4 slave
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
  // settings
  output gx_region_t [        NumRegions-1:0]                     regions,
  output logic       [          NumNodes-1:0][      NumPorts-1:0] anchor_en,
  output logic       [AnchorTimeoutWidth-1:0]                     anchor_timeout,
  output logic       [          NumNodes-1:0][               3:0] qos_thresh,
  output logic       [          NumNodes-1:0][              10:0] qos_rate,
  output logic       [          NumNodes-1:0][               9:0] qos_depth,
  // error events, initiators then targets by node, and unknown-ID responses with bit 1 for B
  input  gx_err_t    [     NumErrSources-1:0]                     err_events,
  input  logic       [          NumNodes-1:0][               1:0] err_unknown,
  // latency samples at ejection, one per node and cycle
  input  logic       [          NumNodes-1:0]                     lat_valid,
  input  logic       [          NumNodes-1:0]                     lat_crit,
  input  logic       [          NumNodes-1:0]                     lat_response,
  input  logic       [          NumNodes-1:0][     NodeWidth-1:0] lat_source,
  input  logic       [          NumNodes-1:0][TimestampWidth-1:0] lat_cycles
);

  // Register map
  localparam logic [31:0] BuildIdValue = 32'h4758_4E43;
  localparam logic [31:0] BuildVersionValue = 32'h0000_0100;
  localparam int unsigned NumCauses = 3;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned TargetWidth = (NumNodes > 1) ? $clog2(NumNodes) : 1;
  localparam logic [NodeWidth-1:0] TargetMask = NodeWidth'((1 << TargetWidth) - 1);
  localparam int unsigned RegionIndexWidth = (NumRegions > 1) ? $clog2(NumRegions) : 1;
  localparam int unsigned NodeIndexWidth = (NumNodes > 1) ? $clog2(NumNodes) : 1;
  localparam int unsigned IndexWidth = (RegionIndexWidth > NodeIndexWidth) ? RegionIndexWidth :
                                                                             NodeIndexWidth;
  localparam int unsigned QosThreshWidth = 4;
  localparam int unsigned QosRateWidth = 11;
  localparam int unsigned QosDepthWidth = 10;
  localparam logic [QosThreshWidth-1:0] QosThreshReset = 4'd15;
  localparam logic [QosDepthWidth-1:0] QosDepthReset = 10'd18;
  localparam logic [AnchorTimeoutWidth-1:0] AnchorTimeoutReset = AnchorTimeoutWidth'(AnchorTimeoutDefault);
  localparam logic [NumPorts-1:0] AnchorEnReset = '1;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned ClassCrit = 0;
  localparam int unsigned ClassBulk = 1;

  if (NumRegions > 16 || NumNodes > 16) begin : g_map_check
    $error("the register map holds at most 16 regions and 16 nodes");
  end

  typedef enum logic [4:0] {
    RegNone,
    RegBuildId,
    RegBuildVersion,
    RegBuildMesh,
    RegBuildSizes,
    RegBuildBuffers,
    RegBuildInitWidth,
    RegBuildTgtWidth,
    RegBuildAsync,
    RegIrqStatus,
    RegIrqEnable,
    RegErrInfo,
    RegErrAddrLo,
    RegErrAddrHi,
    RegErrCountDecode,
    RegErrCountSub,
    RegErrCountProto,
    RegErrClear,
    RegAnchorTimeout,
    RegRegionBase,
    RegRegionLimit,
    RegRegionCtrl,
    RegAnchorEn,
    RegQosThresh,
    RegQosReg,
    RegLatCrit,
    RegLatBulk
  } reg_e;

  // Latency record, one per node and class
  typedef struct packed {
    logic                      valid;
    logic                      response;
    logic [NodeWidth-1:0]      source;
    logic [TimestampWidth-1:0] worst;
  } lat_record_t;

  // Bytes of a write with their strobes applied over the old value
  function automatic logic [31:0] apply_strobes(logic [31:0] old_value, logic [31:0] data,
                                                logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Address decode
  function automatic reg_e decode_reg(logic [11:2] addr);
    logic [3:0] page;
    logic [5:0] word;
    page = addr[11:8];
    word = addr[7:2];
    case (page)
      4'h0: begin
        case (word)
          6'h00:   return RegBuildId;
          6'h01:   return RegBuildVersion;
          6'h02:   return RegBuildMesh;
          6'h03:   return RegBuildSizes;
          6'h04:   return RegBuildBuffers;
          6'h05:   return RegBuildInitWidth;
          6'h06:   return RegBuildTgtWidth;
          6'h07:   return RegBuildAsync;
          6'h08:   return RegIrqStatus;
          6'h09:   return RegIrqEnable;
          6'h0C:   return RegErrInfo;
          6'h0D:   return RegErrAddrLo;
          6'h0E:   return RegErrAddrHi;
          6'h0F:   return RegErrCountDecode;
          6'h10:   return RegErrCountSub;
          6'h11:   return RegErrCountProto;
          6'h12:   return RegErrClear;
          6'h14:   return RegAnchorTimeout;
          default: return RegNone;
        endcase
      end
      4'h1: begin
        if (32'(addr[7:4]) >= NumRegions) return RegNone;
        case (addr[3:2])
          2'd0:    return RegRegionBase;
          2'd1:    return RegRegionLimit;
          2'd2:    return RegRegionCtrl;
          default: return RegNone;
        endcase
      end
      4'h2: begin
        if (addr[7:6] != 2'd0 || 32'(addr[5:2]) >= NumNodes) return RegNone;
        return RegAnchorEn;
      end
      4'h3: begin
        if (addr[7] || 32'(addr[6:3]) >= NumNodes) return RegNone;
        return addr[2] ? RegQosReg : RegQosThresh;
      end
      4'h4: begin
        if (addr[7] || 32'(addr[6:3]) >= NumNodes) return RegNone;
        return addr[2] ? RegLatBulk : RegLatCrit;
      end
      default: return RegNone;
    endcase
  endfunction

  function automatic logic [IndexWidth-1:0] decode_index(logic [11:2] addr);
    case (addr[11:8])
      4'h1:    return IndexWidth'(addr[7:4]);
      4'h2:    return IndexWidth'(addr[5:2]);
      4'h3:    return IndexWidth'(addr[6:3]);
      4'h4:    return IndexWidth'(addr[6:3]);
      default: return '0;
    endcase
  endfunction

  // Register storage
  logic        [         NumCauses-1:0]                     irq_enable_q;
  logic        [AnchorTimeoutWidth-1:0]                     anchor_timeout_q;
  logic        [        NumRegions-1:0][     PageWidth-1:0] region_base_q;
  logic        [        NumRegions-1:0][     PageWidth-1:0] region_limit_q;
  logic        [        NumRegions-1:0][     NodeWidth-1:0] region_target_q;
  logic        [        NumRegions-1:0]                     region_enable_q;
  logic        [          NumNodes-1:0][      NumPorts-1:0] anchor_en_q;
  logic        [          NumNodes-1:0][QosThreshWidth-1:0] qos_thresh_q;
  logic        [          NumNodes-1:0][  QosRateWidth-1:0] qos_rate_q;
  logic        [          NumNodes-1:0][ QosDepthWidth-1:0] qos_depth_q;
  lat_record_t [          NumNodes-1:0][    NumClasses-1:0] lat_q;
  lat_record_t [          NumNodes-1:0][    NumClasses-1:0] lat_next;

  // Error log
  gx_err_t                                                  err_record;
  logic        [         NumCauses-1:0][    CountWidth-1:0] err_counts;
  logic        [         NumCauses-1:0]                     irq_status;

  // APB inputs, registered every cycle
  logic                                                     psel_q;
  logic                                                     penable_q;
  logic                                                     pwrite_q;
  logic        [                  11:0]                     paddr_q;
  logic        [                  31:0]                     pwdata_q;
  logic        [                   3:0]                     pstrb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
      pwrite_q  <= 1'b0;
      paddr_q   <= '0;
      pwdata_q  <= '0;
      pstrb_q   <= '0;
    end else begin
      psel_q    <= apb_psel;
      penable_q <= apb_penable;
      pwrite_q  <= apb_pwrite;
      paddr_q   <= apb_paddr;
      pwdata_q  <= apb_pwdata;
      pstrb_q   <= apb_pstrb;
    end
  end

  // Access state. The registered inputs still show an access phase in the
  // cycle after its handshake, and done_q keeps that from starting another.
  logic                  busy_q;
  logic                  done_q;
  logic                  stage_q;
  logic                  write_q;
  logic                  pready_q;
  logic                  pslverr_q;
  logic [          31:0] prdata_q;
  reg_e                  sel_q;
  logic [IndexWidth-1:0] index_q;
  logic [          31:0] wdata_q;
  logic [           3:0] strb_q;
  logic                  start;
  logic                  commit;
  logic                  read_out;
  logic [          31:0] read_value;

  assign start       = psel_q && !busy_q && !(penable_q && done_q);
  assign commit      = stage_q && write_q && (sel_q != RegNone);
  assign read_out    = stage_q && !write_q;
  assign apb_pready  = pready_q;
  assign apb_pslverr = pslverr_q;
  assign apb_prdata  = prdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      stage_q   <= 1'b0;
      write_q   <= 1'b0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      sel_q     <= RegNone;
      index_q   <= '0;
      wdata_q   <= '0;
      strb_q    <= '0;
    end else begin
      busy_q    <= start || (busy_q && !pready_q);
      done_q    <= pready_q;
      stage_q   <= start;
      pready_q  <= stage_q;
      pslverr_q <= stage_q && sel_q == RegNone;
      prdata_q  <= read_out ? read_value : '0;
      if (start) begin
        sel_q   <= decode_reg(paddr_q[11:2]);
        index_q <= decode_index(paddr_q[11:2]);
        write_q <= pwrite_q;
        wdata_q <= pwdata_q;
        strb_q  <= pstrb_q;
      end
    end
  end

  // Register words as they read. A write keeps the bytes of the word that it
  // does not strobe, and only software writes an RW register, so the word is
  // still current when the write commits.
  function automatic logic [31:0] lat_word(lat_record_t record);
    logic [31:0] word;
    word                     = '0;
    word[TimestampWidth-1:0] = record.worst;
    word[16+:NodeWidth]      = record.source;
    word[20]                 = record.response;
    word[31]                 = record.valid;
    return word;
  endfunction

  logic [          31:0]       irq_enable_word;
  logic [          31:0]       anchor_timeout_word;
  logic [NumRegions-1:0][31:0] region_base_word;
  logic [NumRegions-1:0][31:0] region_limit_word;
  logic [NumRegions-1:0][31:0] region_ctrl_word;
  logic [  NumNodes-1:0][31:0] anchor_en_word;
  logic [  NumNodes-1:0][31:0] qos_thresh_word;
  logic [  NumNodes-1:0][31:0] qos_reg_word;

  always_comb begin
    irq_enable_word = '0;
    irq_enable_word[NumCauses-1:0] = irq_enable_q;
    anchor_timeout_word = '0;
    anchor_timeout_word[AnchorTimeoutWidth-1:0] = anchor_timeout_q;
    for (int k = 0; k < NumRegions; k++) begin
      region_base_word[k] = '0;
      region_base_word[k][PageWidth-1:0] = region_base_q[k];
      region_limit_word[k] = '0;
      region_limit_word[k][PageWidth-1:0] = region_limit_q[k];
      region_ctrl_word[k] = '0;
      region_ctrl_word[k][NodeWidth-1:0] = region_target_q[k];
      region_ctrl_word[k][31] = region_enable_q[k];
    end
    for (int n = 0; n < NumNodes; n++) begin
      anchor_en_word[n] = '0;
      anchor_en_word[n][NumPorts-1:0] = anchor_en_q[n];
      qos_thresh_word[n] = '0;
      qos_thresh_word[n][QosThreshWidth-1:0] = qos_thresh_q[n];
      qos_reg_word[n] = '0;
      qos_reg_word[n][QosRateWidth-1:0] = qos_rate_q[n];
      qos_reg_word[n][16+:QosDepthWidth] = qos_depth_q[n];
    end
  end

  // Read data, picked in the second access cycle from the registered decode.
  // A latency record is read as it stands after that cycle, so a read sees
  // every sample that reached the record by then.
  logic [RegionIndexWidth-1:0] sel_region;
  logic [  NodeIndexWidth-1:0] sel_node;
  logic                        sel_class;

  assign sel_region = index_q[RegionIndexWidth-1:0];
  assign sel_node   = index_q[NodeIndexWidth-1:0];
  assign sel_class  = (sel_q == RegLatBulk) ? 1'(ClassBulk) : 1'(ClassCrit);

  always_comb begin
    read_value = '0;
    case (sel_q)
      RegBuildId:             read_value = BuildIdValue;
      RegBuildVersion:        read_value = BuildVersionValue;
      RegBuildMesh: begin
        read_value[3:0]   = 4'(Cfg.MeshX);
        read_value[7:4]   = 4'(Cfg.MeshY);
        read_value[11:8]  = 4'(Cfg.VcDepth);
        read_value[13:12] = 2'(Cfg.LinkStages);
        read_value[31:16] = 16'(Cfg.FlitWidth);
      end
      RegBuildSizes: begin
        read_value[7:0]   = 8'(Cfg.NumRegions);
        read_value[15:8]  = 8'(Cfg.RetIdShare);
        read_value[23:16] = 8'(Cfg.NumIds);
        read_value[31:24] = 8'(Cfg.AxiIdWidth);
      end
      RegBuildBuffers: begin
        read_value[15:0]  = 16'(Cfg.RobSlots);
        read_value[31:16] = 16'(Cfg.RespStageSlots);
      end
      RegBuildInitWidth:      read_value = Cfg.InitWidth;
      RegBuildTgtWidth:       read_value = Cfg.TgtWidth;
      RegBuildAsync:          read_value = {Cfg.TgtAsync, Cfg.InitAsync};
      RegIrqStatus:           read_value[NumCauses-1:0] = irq_status;
      RegIrqEnable:           read_value = irq_enable_word;
      RegErrInfo: begin
        read_value[3:0]  = err_record.node;
        read_value[4]    = err_record.write;
        read_value[5]    = err_record.crit;
        read_value[10:8] = err_record.kind;
        read_value[31]   = err_record.valid;
      end
      RegErrAddrLo:           read_value = err_record.addr[31:0];
      RegErrAddrHi:           read_value[7:0] = err_record.addr[AddrWidth-1:32];
      RegErrCountDecode:      read_value[CountWidth-1:0] = err_counts[0];
      RegErrCountSub:         read_value[CountWidth-1:0] = err_counts[1];
      RegErrCountProto:       read_value[CountWidth-1:0] = err_counts[2];
      RegAnchorTimeout:       read_value = anchor_timeout_word;
      RegRegionBase:          read_value = region_base_word[sel_region];
      RegRegionLimit:         read_value = region_limit_word[sel_region];
      RegRegionCtrl:          read_value = region_ctrl_word[sel_region];
      RegAnchorEn:            read_value = anchor_en_word[sel_node];
      RegQosThresh:           read_value = qos_thresh_word[sel_node];
      RegQosReg:              read_value = qos_reg_word[sel_node];
      RegLatCrit, RegLatBulk: read_value = lat_word(lat_next[sel_node][sel_class]);
      default:                read_value = '0;
    endcase
  end

  // Byte lanes are ignored
  logic unused_lanes;
  assign unused_lanes = ^paddr_q[1:0];

  // Global settings. Only the fields of a merged word are written back.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] irq_enable_new;
  logic [31:0] anchor_timeout_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign irq_enable_new     = apply_strobes(irq_enable_word, wdata_q, strb_q);
  assign anchor_timeout_new = apply_strobes(anchor_timeout_word, wdata_q, strb_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q     <= '0;
      anchor_timeout_q <= AnchorTimeoutReset;
    end else if (commit) begin
      if (sel_q == RegIrqEnable) irq_enable_q <= irq_enable_new[NumCauses-1:0];
      if (sel_q == RegAnchorTimeout) anchor_timeout_q <= anchor_timeout_new[AnchorTimeoutWidth-1:0];
    end
  end

  // Region table
  for (genvar k = 0; k < NumRegions; k++) begin : g_region
    logic        write_this;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] base_new;
    logic [31:0] limit_new;
    logic [31:0] ctrl_new;
    /* verilator lint_on UNUSEDSIGNAL */

    assign write_this = commit && (sel_region == RegionIndexWidth'(k));
    assign base_new   = apply_strobes(region_base_word[k], wdata_q, strb_q);
    assign limit_new  = apply_strobes(region_limit_word[k], wdata_q, strb_q);
    assign ctrl_new   = apply_strobes(region_ctrl_word[k], wdata_q, strb_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        region_base_q[k]   <= '0;
        region_limit_q[k]  <= '0;
        region_target_q[k] <= '0;
        region_enable_q[k] <= 1'b0;
      end else if (write_this) begin
        if (sel_q == RegRegionBase) region_base_q[k] <= base_new[PageWidth-1:0];
        if (sel_q == RegRegionLimit) region_limit_q[k] <= limit_new[PageWidth-1:0];
        if (sel_q == RegRegionCtrl) begin
          region_target_q[k] <= ctrl_new[NodeWidth-1:0] & TargetMask;
          region_enable_q[k] <= ctrl_new[31];
        end
      end
    end

    assign regions[k].enable = region_enable_q[k];
    assign regions[k].target = region_target_q[k];
    assign regions[k].base   = region_base_q[k];
    assign regions[k].limit  = region_limit_q[k];
  end

  // Per-node settings and latency records
  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    logic               write_this;
    logic               clear_crit;
    logic               clear_bulk;
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [31:0] anchor_en_new;
    logic        [31:0] qos_thresh_new;
    logic        [31:0] qos_reg_new;
    /* verilator lint_on UNUSEDSIGNAL */
    lat_record_t        sample;

    assign write_this     = commit && (sel_node == NodeIndexWidth'(n));
    assign anchor_en_new  = apply_strobes(anchor_en_word[n], wdata_q, strb_q);
    assign qos_thresh_new = apply_strobes(qos_thresh_word[n], wdata_q, strb_q);
    assign qos_reg_new    = apply_strobes(qos_reg_word[n], wdata_q, strb_q);
    // Any write clears a latency record, whatever its data and strobes.
    assign clear_crit     = write_this && (sel_q == RegLatCrit);
    assign clear_bulk     = write_this && (sel_q == RegLatBulk);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        anchor_en_q[n]  <= AnchorEnReset;
        qos_thresh_q[n] <= QosThreshReset;
        qos_rate_q[n]   <= '0;
        qos_depth_q[n]  <= QosDepthReset;
      end else if (write_this) begin
        if (sel_q == RegAnchorEn) anchor_en_q[n] <= anchor_en_new[NumPorts-1:0];
        if (sel_q == RegQosThresh) qos_thresh_q[n] <= qos_thresh_new[QosThreshWidth-1:0];
        if (sel_q == RegQosReg) begin
          qos_rate_q[n]  <= qos_reg_new[QosRateWidth-1:0];
          qos_depth_q[n] <= qos_reg_new[16+:QosDepthWidth];
        end
      end
    end

    // Samples are registered as they arrive from the tile
    logic                      lat_valid_q;
    logic                      lat_crit_q;
    logic                      lat_response_q;
    logic [     NodeWidth-1:0] lat_source_q;
    logic [TimestampWidth-1:0] lat_cycles_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lat_valid_q    <= 1'b0;
        lat_crit_q     <= 1'b0;
        lat_response_q <= 1'b0;
        lat_source_q   <= '0;
        lat_cycles_q   <= '0;
      end else begin
        lat_valid_q    <= lat_valid[n];
        lat_crit_q     <= lat_crit[n];
        lat_response_q <= lat_response[n];
        lat_source_q   <= lat_source[n];
        lat_cycles_q   <= lat_cycles[n];
      end
    end

    assign sample.valid    = 1'b1;
    assign sample.response = lat_response_q;
    assign sample.source   = lat_source_q;
    assign sample.worst    = lat_cycles_q;

    // A sample reaches its record at the end of the third cycle after its
    // tail was ejected. The clear commits at the end of the second access
    // cycle and drops the sample of the cycle after, so every tail ejected
    // before the first access cycle goes with the record. A read takes the
    // record of its second access cycle, which holds every tail ejected
    // before the setup cycle.
    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      logic clear;
      logic cleared_q;
      logic take;

      assign clear = (c == ClassCrit) ? clear_crit : clear_bulk;
      assign take  = lat_valid_q && (lat_crit_q == (c == ClassCrit)) && !cleared_q
                     && (!lat_q[n][c].valid || lat_cycles_q > lat_q[n][c].worst);

      always_comb begin
        if (clear) lat_next[n][c] = '0;
        else if (take) lat_next[n][c] = sample;
        else lat_next[n][c] = lat_q[n][c];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lat_q[n][c] <= '0;
          cleared_q   <= 1'b0;
        end else begin
          lat_q[n][c] <= lat_next[n][c];
          cleared_q   <= clear;
        end
      end

`ifndef SYNTHESIS
      cleared_two_cycles :
      assert property (@(posedge clk) disable iff (!rst_n)
          clear |=> lat_q[n][c] == '0 ##1 lat_q[n][c] == '0);
`endif
    end
  end

  assign anchor_en      = anchor_en_q;
  assign anchor_timeout = anchor_timeout_q;
  assign qos_thresh     = qos_thresh_q;
  assign qos_rate       = qos_rate_q;
  assign qos_depth      = qos_depth_q;

  // Error log and interrupt
  logic                 clear_record;
  logic                 clear_counts;
  logic [NumCauses-1:0] clear_status;

  assign clear_record = commit && (sel_q == RegErrClear) && strb_q[0] && wdata_q[0];
  assign clear_counts = commit && (sel_q == RegErrClear) && strb_q[0] && wdata_q[1];
  assign clear_status = (commit && (sel_q == RegIrqStatus) && strb_q[0]) ?
      wdata_q[NumCauses-1:0] : '0;

  gx_cfg_err #(
    .NumNodes(NumNodes)
  ) u_err (
    .clk         (clk),
    .rst_n       (rst_n),
    .events      (err_events),
    .unknown     (err_unknown),
    .clear_record(clear_record),
    .clear_counts(clear_counts),
    .clear_status(clear_status),
    .record      (err_record),
    .counts      (err_counts),
    .status      (irq_status)
  );

  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_q <= 1'b0;
    else irq_q <= |(irq_status & irq_enable_q);
  end

  assign irq = irq_q;

`ifndef SYNTHESIS
  // APB4 protocol at the slave
  apb_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable);

  apb_enable_only_selected :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  // verilog_format: off
  apb_stable_in_access : assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !(apb_penable && apb_pready)
    |=> $stable(apb_paddr) && $stable(apb_pwrite) && $stable(apb_pwdata) && $stable(apb_pstrb));
  // verilog_format: on

  apb_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable);

  apb_enable_drops_after_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready |=> !apb_penable);

  // Wait states as specified, counted from the cycle in which an access
  // starts, which is the first access cycle when its setup was registered
  two_waits :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !apb_pready ##1 apb_pready);

  ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  read_data_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pready |-> apb_prdata == '0);

  commit_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> apb_pready);

  // Interrupt, one cycle behind its causes
  irq_is_enabled_status :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(irq_status & irq_enable_q)
  ));
`endif

endmodule
