// Response streams of the target interface and their share of the staging RAM
//
// Both class streams read their data through the one read port of the response
// staging RAM. A stream that sent a flit in the last cycle reads first. The link
// takes one flit a cycle, so every flit sent is replaced by a read in the next
// cycle and a stream in a packet never runs dry, even when it is sent every cycle.
module gx_tgt_inject
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned WordWidth = Cfg.FlitWidth + 2,
  localparam int unsigned RespSlotWidth = $clog2(Cfg.RespStageSlots),
  localparam int unsigned BeatsWidth = $clog2(MaxPacketBeats + 1)
) (
  input  logic                                                clk,
  input  logic                                                rst_n,
  // next packet of each class, [class] with 0 for bulk
  output logic         [              1:0]                    stream_free,
  input  logic         [              1:0]                    stream_load,
  input  gx_head_t                                            head_new,
  input  logic         [   BeatsWidth-1:0]                    head_beats,
  input  logic         [RespSlotWidth-1:0]                    head_slot,
  input  logic         [TimestampWidth-1:0]                   timestamp,
  // staging RAM read port and slot release
  output logic                                                ram_rd_en,
  output logic         [RespSlotWidth-1:0]                    ram_rd_addr,
  input  logic         [    WordWidth-1:0]                    rd_word,
  output logic         [              1:0]                    ring_release,
  output logic         [              1:0][RespSlotWidth-1:0] ring_release_slot,
  // packet streams, index 0 critical on VC 2 and index 1 bulk on VC 3
  output logic         [              1:0]                    inj_valid,
  output gx_flit_ctl_t [              1:0]                    inj_ctl,
  output logic         [              1:0][ PayloadWidth-1:0] inj_payload,
  input  logic         [              1:0]                    inj_ready
);

  localparam int unsigned CritSlots = MaxPacketBeats;
  localparam int unsigned BulkSlots = Cfg.RespStageSlots - CritSlots;
  localparam int unsigned Bulk = 0;
  localparam int unsigned Crit = 1;

  typedef logic [RespSlotWidth-1:0] slot_t;

  logic  [1:0] rd_req;
  logic  [1:0] rd_urgent;
  slot_t [1:0] rd_slot;
  logic  [1:0] rd_grant;
  logic        rd_turn_q;

  // Read port arbitration
  logic  [1:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_q <= '0;
    else taken_q <= {inj_valid[0] && inj_ready[0], inj_valid[1] && inj_ready[1]};
  end

  always_comb begin
    rd_grant = '0;
    if (rd_req[Crit] && taken_q[Crit]) begin
      rd_grant[Crit] = 1'b1;
    end else if (rd_req[Bulk] && taken_q[Bulk]) begin
      rd_grant[Bulk] = 1'b1;
    end else if (rd_req[Crit] && rd_urgent[Crit] && rd_req[Bulk] && rd_urgent[Bulk]) begin
      rd_grant[rd_turn_q] = 1'b1;
    end else if (rd_req[Crit] && rd_urgent[Crit]) begin
      rd_grant[Crit] = 1'b1;
    end else if (rd_req[Bulk] && rd_urgent[Bulk]) begin
      rd_grant[Bulk] = 1'b1;
    end else if (rd_req[Crit]) begin
      rd_grant[Crit] = 1'b1;
    end else if (rd_req[Bulk]) begin
      rd_grant[Bulk] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_turn_q <= 1'b0;
    else if (|rd_grant) rd_turn_q <= rd_grant[Bulk];
  end

  assign ram_rd_en         = |rd_grant;
  assign ram_rd_addr       = rd_slot[rd_grant[Crit]];
  assign ring_release      = rd_grant;
  assign ring_release_slot = rd_slot;

  // Streams, index 0 critical on VC 2 and index 1 bulk on VC 3
  for (genvar cls = 0; cls < 2; cls++) begin : g_stream
    localparam int unsigned Slots = (cls == Crit) ? CritSlots : BulkSlots;
    localparam int unsigned Offset = (cls == Crit) ? 0 : CritSlots;
    localparam int unsigned Lane = (cls == Crit) ? 0 : 1;
    localparam int unsigned LocalWidth = $clog2(Slots);
    logic [LocalWidth-1:0] local_slot;

    gx_tgt_stream #(
      .Cfg  (Cfg),
      .Vc   ((cls == Crit) ? VcRespCrit : VcRespBulk),
      .Slots(Slots)
    ) u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_free  (stream_free[cls]),
      .head_load  (stream_load[cls]),
      .head_flit  (head_new),
      .head_beats (head_beats),
      .head_slot  (LocalWidth'(32'(head_slot) - Offset)),
      .timestamp  (timestamp),
      .rd_req     (rd_req[cls]),
      .rd_urgent  (rd_urgent[cls]),
      .rd_slot    (local_slot),
      .rd_grant   (rd_grant[cls]),
      .rd_data    (rd_word),
      .inj_valid  (inj_valid[Lane]),
      .inj_ctl    (inj_ctl[Lane]),
      .inj_payload(inj_payload[Lane]),
      .inj_ready  (inj_ready[Lane])
    );

    assign rd_slot[cls] = slot_t'(32'(local_slot) + Offset);
  end

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant));
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) (stream_load & ~stream_free) == '0);
`endif

endmodule
