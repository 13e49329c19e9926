// R channel of the reorder buffer
//
// One tag is loaded at a time and its beats are read from the store in order,
// one per cycle while beats are there and the output queue has room. A tag that
// is not the last of its burst is followed by the next tag of the same ID, so R
// never interleaves bursts. Between bursts we start the candidate register, a
// list front whose first beat is stored, picked a cycle ahead, critical first.
// The RAM's one-cycle read is hidden by a three-entry output queue, which
// counts reads in flight against its free entries. The queue shifts towards
// its head, so R leaves from a register, and each beat takes its AXI ID on the
// way in.
module gx_rob_rchan
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumTags = Cfg.ReadTags,
  localparam int unsigned TagIndexWidth = (NumTags > 1) ? $clog2(NumTags) : 1,
  localparam int unsigned DataWidth = Cfg.FlitWidth + 2,
  localparam int unsigned BeatsWidth = 10,
  localparam int unsigned AxiIdWidth = Cfg.AxiIdWidth
) (
  input  logic                                        clk,
  input  logic                                        rst_n,
  // AXI ID of every local ID
  input  logic [   Cfg.NumIds-1:0][   AxiIdWidth-1:0] id_table,
  // read tag state
  input  logic [      NumTags-1:0]                    tag_head,
  input  logic [      NumTags-1:0]                    tag_has_next,
  input  logic [      NumTags-1:0][TagIndexWidth-1:0] tag_next,
  input  logic [      NumTags-1:0][ LocalIdWidth-1:0] tag_id,
  input  logic [      NumTags-1:0]                    tag_crit,
  input  logic [      NumTags-1:0]                    tag_decerr,
  input  logic [      NumTags-1:0]                    tag_last,
  input  logic [      NumTags-1:0][   BeatsWidth-1:0] tag_beats_m1,
  input  logic [      NumTags-1:0]                    tag_has_beat,
  // tag taken in this cycle
  input  logic                                        alloc_valid,
  input  logic [ LocalIdWidth-1:0]                    alloc_id,
  input  logic [TagIndexWidth-1:0]                    alloc_tag,
  input  logic                                        alloc_decerr,
  input  logic                                        alloc_last,
  input  logic [   BeatsWidth-1:0]                    alloc_beats_m1,
  // beat leaving the ROB, and its tag finishing
  output logic                                        issue_valid,
  output logic                                        issue_decerr,
  output logic [TagIndexWidth-1:0]                    issue_tag,
  output logic                                        finish_valid,
  // store read port
  output logic                                        store_rd_valid,
  input  logic [    DataWidth-1:0]                    store_rd_data,
  // AXI R
  output logic                                        r_valid,
  input  logic                                        r_ready,
  output logic [ LocalIdWidth-1:0]                    r_id,
  output logic [   AxiIdWidth-1:0]                    r_axi_id,
  output logic [Cfg.FlitWidth-1:0]                    r_data,
  output logic [              1:0]                    r_resp,
  output logic                                        r_last
);

  localparam int unsigned QueueDepth = 3;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef logic [TagIndexWidth-1:0] tag_t;
  typedef logic [LocalIdWidth-1:0] id_t;
  typedef struct packed {
    logic [AxiIdWidth-1:0]    axi_id;
    id_t                      id;
    logic                     last;
    logic [1:0]               resp;
    logic [Cfg.FlitWidth-1:0] data;
  } beat_t;

  // Reader state, with the loaded tag's attributes copied at load
  logic                   busy_q;
  logic                   wait_q;
  tag_t                   tag_q;
  id_t                    id_q;
  logic  [BeatsWidth-1:0] left_q;
  logic  [   NumTags-1:0] cur_onehot_q;
  logic                   cur_decerr_q;
  logic                   cur_last_q;

  // Read in flight and output queue
  logic                   flight_valid_q;
  logic                   flight_decerr_q;
  logic                   flight_last_q;
  id_t                    flight_id_q;
  beat_t [QueueDepth-1:0] queue_q;
  logic  [QueueDepth-1:0] queue_valid_q;
  beat_t [QueueDepth-1:0] shifted;
  logic  [QueueDepth-1:0] shifted_valid;

  logic                   room;
  logic                   cur_ready;
  logic                   cur_final;
  logic                   burst_end;
  logic                   follow_next;
  logic                   follow_alloc;
  logic                   pick_needed;
  logic  [   NumTags-1:0] tag_ready;
  logic  [   NumTags-1:0] next_onehot;
  logic  [   NumTags-1:0] follow_onehot;
  logic  [   NumTags-1:0] alloc_onehot;
  logic  [   NumTags-1:0] next_offer_q;
  logic                   next_offer;
  logic  [   NumTags-1:0] pick_req;
  logic                   pick_valid;
  tag_t                   pick_tag;
  logic                   pick_crit;
  logic  [   NumTags-1:0] pick_onehot;
  logic                   cand_valid_q;
  logic                   cand_crit_q;
  tag_t                   cand_tag_q;
  logic  [   NumTags-1:0] cand_onehot_q;
  logic                   cand_take;
  logic                   cand_load;
  logic                   load_valid;
  tag_t                   load_tag;
  id_t                    load_id;
  logic  [   NumTags-1:0] load_onehot;
  logic                   load_decerr;
  logic                   load_last;
  logic  [BeatsWidth-1:0] load_beats_m1;
  tag_t                   follow_tag;
  logic                   loaded_has_next;
  logic                   queue_push;
  logic                   queue_pop;
  beat_t                  queue_in;

  // Issue of the loaded tag's next beat
  assign room = !queue_valid_q[QueueDepth-1] && !(queue_valid_q[QueueDepth-2] && flight_valid_q);
  assign cur_ready = cur_decerr_q || (cur_onehot_q & tag_has_beat) != '0;
  assign cur_final = (left_q == '0);
  assign issue_valid = busy_q && cur_ready && room;
  assign issue_decerr = cur_decerr_q;
  assign issue_tag = tag_q;
  assign finish_valid = issue_valid && cur_final;
  assign burst_end = finish_valid && cur_last_q;

  assign store_rd_valid = issue_valid && !cur_decerr_q;

  // The loaded tag's list entry is read through its one-hot copy, which is
  // shallower than a multiplexer on tag_q. The copy is zero while no tag is
  // loaded, and neither result is used then.
  always_comb begin
    loaded_has_next = (cur_onehot_q & tag_has_next) != '0;
    follow_tag = '0;
    for (int tag = 0; tag < NumTags; tag++) begin
      if (cur_onehot_q[tag]) follow_tag = follow_tag | tag_next[tag];
    end
  end

  // Next tag of the same burst, already listed or appended in this cycle
  assign follow_next = finish_valid && !cur_last_q && loaded_has_next;
  assign follow_alloc = alloc_valid && alloc_id == id_q &&
      ((finish_valid && !cur_last_q && !loaded_has_next) || wait_q);

  // Start of a new burst. The next burst of the loaded ID is offered while the
  // last tag of its burst is loaded, which keeps the beat checks out of the
  // picker's request, and the picker moves only when a pick is needed.
  assign next_offer = busy_q && cur_last_q && loaded_has_next;

  for (genvar tag = 0; tag < NumTags; tag++) begin : g_tag
    assign tag_ready[tag]     = tag_decerr[tag] || tag_has_beat[tag];
    assign follow_onehot[tag] = follow_tag == tag_t'(tag);
    assign next_onehot[tag]   = next_offer && follow_onehot[tag];
    assign alloc_onehot[tag]  = alloc_tag == tag_t'(tag);
  end

  // The loaded tag and the candidate are kept one-hot as well, so that the
  // picker's request comes from registers alone
  assign pick_needed = (!busy_q && !wait_q) || burst_end;
  assign pick_req    = tag_ready & (tag_head | next_offer_q) & ~cur_onehot_q & ~cand_onehot_q;
  assign pick_crit   = (pick_req & tag_crit) != '0;

  gx_rob_pick #(
    .Width(NumTags)
  ) u_pick (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (pick_req),
    .prio        (tag_crit),
    .advance     (cand_load),
    .grant_valid (pick_valid),
    .grant_index (pick_tag),
    .grant_onehot(pick_onehot)
  );

  // The next burst of the loaded ID is offered from a register, a cycle after
  // its tag is loaded. In the first cycle it still names the follower of the
  // tag before, which is a list front by then or the loaded tag itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_offer_q <= '0;
    else next_offer_q <= next_onehot;
  end

  // Candidate of the next burst. It stays until it is started, unless it is
  // bulk and a critical burst is ready, so the pick is a cycle old at most in
  // its priority. A tag stays ready and at its list front until it is started,
  // so a candidate never goes stale.
  assign cand_take = pick_needed && cand_valid_q;
  assign cand_load = !cand_valid_q || cand_take || (pick_crit && !cand_crit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q  <= 1'b0;
      cand_crit_q   <= 1'b0;
      cand_tag_q    <= '0;
      cand_onehot_q <= '0;
    end else if (cand_load) begin
      cand_valid_q  <= pick_valid;
      cand_crit_q   <= pick_crit;
      cand_tag_q    <= pick_tag;
      cand_onehot_q <= pick_onehot;
    end
  end

  // A tag taken in this cycle has no list entry or attributes yet, so they
  // come from the grant
  always_comb begin
    load_valid    = 1'b0;
    load_tag      = cand_tag_q;
    load_id       = tag_id[cand_tag_q];
    load_onehot   = cand_onehot_q;
    load_decerr   = tag_decerr[cand_tag_q];
    load_last     = tag_last[cand_tag_q];
    load_beats_m1 = tag_beats_m1[cand_tag_q];
    if (follow_next) begin
      load_valid    = 1'b1;
      load_tag      = follow_tag;
      load_id       = id_q;
      load_onehot   = follow_onehot;
      load_decerr   = tag_decerr[follow_tag];
      load_last     = tag_last[follow_tag];
      load_beats_m1 = tag_beats_m1[follow_tag];
    end else if (follow_alloc) begin
      load_valid    = 1'b1;
      load_tag      = alloc_tag;
      load_id       = alloc_id;
      load_onehot   = alloc_onehot;
      load_decerr   = alloc_decerr;
      load_last     = alloc_last;
      load_beats_m1 = alloc_beats_m1;
    end else if (cand_take) begin
      load_valid = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      wait_q <= 1'b0;
      tag_q  <= '0;
      id_q   <= '0;
      left_q <= '0;
    end else begin
      if (issue_valid) left_q <= left_q - 1'b1;

      if (load_valid) begin
        busy_q <= 1'b1;
        wait_q <= 1'b0;
        tag_q  <= load_tag;
        id_q   <= load_id;
        left_q <= load_beats_m1;
      end else if (finish_valid) begin
        busy_q <= 1'b0;
        wait_q <= !cur_last_q;
      end
    end
  end

  // Copies of the loaded tag's attributes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_onehot_q <= '0;
      cur_decerr_q <= 1'b0;
      cur_last_q   <= 1'b0;
    end else if (load_valid) begin
      cur_onehot_q <= load_onehot;
      cur_decerr_q <= load_decerr;
      cur_last_q   <= load_last;
    end else if (finish_valid) begin
      cur_onehot_q <= '0;
    end
  end

  // Read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q  <= 1'b0;
      flight_decerr_q <= 1'b0;
      flight_last_q   <= 1'b0;
      flight_id_q     <= '0;
    end else begin
      flight_valid_q <= issue_valid;
      if (issue_valid) begin
        flight_decerr_q <= cur_decerr_q;
        flight_last_q   <= burst_end;
        flight_id_q     <= id_q;
      end
    end
  end

  // Output queue
  assign queue_push      = flight_valid_q;
  assign queue_pop       = r_valid && r_ready;
  assign queue_in.axi_id = id_table[flight_id_q];
  assign queue_in.id     = flight_id_q;
  assign queue_in.last   = flight_last_q;
  assign queue_in.resp   = flight_decerr_q ? RespDecerr : store_rd_data[Cfg.FlitWidth+:2];
  assign queue_in.data   = flight_decerr_q ? '0 : store_rd_data[Cfg.FlitWidth-1:0];

  always_comb begin
    shifted       = queue_q;
    shifted_valid = queue_valid_q;
    if (queue_pop) begin
      for (int i = 0; i < QueueDepth - 1; i++) begin
        shifted[i]       = queue_q[i+1];
        shifted_valid[i] = queue_valid_q[i+1];
      end
      shifted_valid[QueueDepth-1] = 1'b0;
    end
  end

  // A push goes to the first place left free after the pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else begin
      queue_valid_q <= shifted_valid;
      for (int i = 0; i < QueueDepth; i++) begin
        if (queue_push && !shifted_valid[i] && (i == 0 || shifted_valid[i-1])) begin
          queue_valid_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    queue_q <= shifted;
    for (int i = 0; i < QueueDepth; i++) begin
      if (queue_push && !shifted_valid[i] && (i == 0 || shifted_valid[i-1])) queue_q[i] <= queue_in;
    end
  end

  assign r_valid  = queue_valid_q[0];
  assign r_id     = queue_q[0].id;
  assign r_axi_id = queue_q[0].axi_id;
  assign r_data   = queue_q[0].data;
  assign r_resp   = queue_q[0].resp;
  assign r_last   = queue_q[0].last;

`ifndef SYNTHESIS
  logic out_open_q;
  id_t  out_id_q;

  // Burst in progress on R
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
      out_id_q   <= '0;
    end else if (queue_pop) begin
      out_open_q <= !r_last;
      out_id_q   <= r_id;
    end
  end

  r_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && !r_ready |=> r_valid);

  r_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && !r_ready |=> $stable(
      {r_id, r_axi_id, r_data, r_resp, r_last}
  ));

  r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && out_open_q |-> r_id == out_id_q);

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      queue_valid_q
  ) + 32'(flight_valid_q) <= QueueDepth);

  queue_packed_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_valid_q[1] -> queue_valid_q[0]) && (queue_valid_q[2] -> queue_valid_q[1]));

  push_has_place :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !shifted_valid[QueueDepth-1]);

  loaded_tag_is_front :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> tag_head[tag_q]);

  loaded_copy_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q |-> cur_onehot_q == NumTags'(1) << tag_q && cur_decerr_q == tag_decerr[tag_q] &&
      cur_last_q == tag_last[tag_q] && left_q <= tag_beats_m1[tag_q]);

  loaded_entry_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q |-> loaded_has_next == tag_has_next[tag_q] && follow_tag == tag_next[tag_q]);

  idle_copy_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_q |-> cur_onehot_q == '0);

  candidate_copy_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_onehot_q == (cand_valid_q ? NumTags'(1) << cand_tag_q : '0));

  burst_stays_on_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && !tag_last[tag_q] ##1 busy_q |-> id_q == $past(
      id_q
  ) && tag_id[tag_q] == id_q);

  candidate_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid_q |-> tag_ready[cand_tag_q] &&
      (tag_head[cand_tag_q] || next_offer_q[cand_tag_q]) &&
      !cur_onehot_q[cand_tag_q]);

  candidate_not_followed :
  assert property (@(posedge clk) disable iff (!rst_n) cand_take |-> !follow_next && !follow_alloc);

  busy_or_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(busy_q && wait_q));
`endif

endmodule
