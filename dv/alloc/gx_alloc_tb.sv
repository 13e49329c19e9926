// Allocator testbench against the C reference model
module gx_alloc_tb;
  import gx_pkg::*;
  import gx_alloc_env_pkg::*;

  localparam gx_cfg_t Cfg = GxCfgSmall;
  localparam int Depth = Cfg.VcDepth;
  localparam int Ports = NumPorts;
  localparam int Vcs = NumVcs;
  localparam int Local = int'(PortLocal);
  localparam int ClockPeriod = 10;

  // Model statistics, in the order the model counts them
  localparam int CountGrants = 0;
  localparam int CountVcAllocs = 1;
  localparam int CountKeySpec = 2;
  localparam int CountKeyNonspec = 3;
  localparam int CountKeyAnchored = 4;
  localparam int CountKeyCrit = 5;
  localparam int CountAnchorSet = 6;
  localparam int CountReleaseTail = 7;
  localparam int CountReleaseTimeout = 8;
  localparam int CountReleaseDisable = 9;
  localparam int CountUpAnchor = 10;

  // Priority keys
  localparam int KeyNone = -1;
  localparam int KeySpec = 0;
  localparam int KeyNonspec = 1;
  localparam int KeyAnchored = 2;
  localparam int KeyCrit = 3;

  // Cycles a request may wait, from the arbitration rules. A critical flit
  // may first wait for the other critical VC of its input to win its own
  // output (two cycles), then lose once at its own output. A bulk flit, while
  // no critical flit and no anchor is present, may wait for the rest of one packet of the
  // other bulk VC of its input, each of whose grants may wait one round at its
  // output, and then lose once at its own output.
  localparam int CritWaitLimit = 4;
  localparam int BulkWaitLimit = 2 * MaxPacketFlits + 4;
  localparam int ProgressLimit = 2000;

  import "DPI-C" function void alloc_ref_reset();
  import "DPI-C" function int alloc_ref_eval(
    input int unsigned in_valid,
    input int unsigned in_head,
    input int unsigned in_tail,
    input int unsigned in_active,
    input int unsigned in_tail_held,
    input longint unsigned in_route,
    input int unsigned credit_avail,
    input int unsigned vc_free,
    input int unsigned vc_owned,
    input longint unsigned vc_owner,
    input int unsigned down_anchor_req,
    input int unsigned anchor_en,
    input int unsigned anchor_timeout,
    output int unsigned vc_alloc_grant,
    output int unsigned sw_grant_valid,
    output int unsigned sw_grant_vc,
    output int unsigned out_vc_alloc,
    output longint unsigned out_vc_alloc_in,
    output int unsigned out_grant_valid,
    output int unsigned out_grant_vc,
    output int unsigned out_grant_in,
    output int unsigned out_grant_head,
    output int unsigned out_grant_tail,
    output int unsigned up_anchor_req
  );
  import "DPI-C" function void alloc_ref_commit();
  import "DPI-C" function int alloc_ref_anchor(input int port);
  import "DPI-C" function int alloc_ref_in_force(input int port, input int unsigned down_anchor_req,
                                                 input int unsigned anchor_en,
                                                 input int unsigned vc_owned);
  import "DPI-C" function longint alloc_ref_count(input int which);

  // DUT ports
  logic clk;
  logic rst_n;
  logic [Ports-1:0][Vcs-1:0] in_valid;
  logic [Ports-1:0][Vcs-1:0] in_head;
  logic [Ports-1:0][Vcs-1:0] in_tail;
  gx_port_e [Ports-1:0][Vcs-1:0] in_route;
  logic [Ports-1:0][Vcs-1:0] in_active;
  logic [Ports-1:0][Vcs-1:0] in_tail_held;
  logic [Ports-1:0][Vcs-1:0] out_credit_avail;
  logic [Ports-1:0][Vcs-1:0] out_vc_free;
  logic [Ports-1:0][Vcs-1:0] out_vc_owned;
  gx_port_e [Ports-1:0][Vcs-1:0] out_vc_owner;
  logic [Ports-1:0][Vcs-1:0] vc_alloc_grant;
  logic [Ports-1:0] sw_grant_valid;
  gx_vc_t [Ports-1:0] sw_grant_vc;
  logic [Ports-1:0][Vcs-1:0] out_vc_alloc;
  gx_port_e [Ports-1:0][Vcs-1:0] out_vc_alloc_in;
  logic [Ports-1:0] out_grant_valid;
  gx_vc_t [Ports-1:0] out_grant_vc;
  gx_port_e [Ports-1:0] out_grant_in;
  logic [Ports-1:0] out_grant_head;
  logic [Ports-1:0] out_grant_tail;
  logic [Ports-1:0][NumBulkVcs-1:0] down_anchor_req;
  logic [Ports-1:0][NumBulkVcs-1:0] up_anchor_req;
  logic [Ports-1:0] anchor_en;
  logic [AnchorTimeoutWidth-1:0] anchor_timeout;

  gx_allocator #(
    .Cfg(Cfg)
  ) dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_head         (in_head),
    .in_tail         (in_tail),
    .in_route        (in_route),
    .in_active       (in_active),
    .in_tail_held    (in_tail_held),
    .out_credit_avail(out_credit_avail),
    .out_vc_free     (out_vc_free),
    .out_vc_owned    (out_vc_owned),
    .out_vc_owner    (out_vc_owner),
    .vc_alloc_grant  (vc_alloc_grant),
    .sw_grant_valid  (sw_grant_valid),
    .sw_grant_vc     (sw_grant_vc),
    .out_vc_alloc    (out_vc_alloc),
    .out_vc_alloc_in (out_vc_alloc_in),
    .out_grant_valid (out_grant_valid),
    .out_grant_vc    (out_grant_vc),
    .out_grant_in    (out_grant_in),
    .out_grant_head  (out_grant_head),
    .out_grant_tail  (out_grant_tail),
    .down_anchor_req (down_anchor_req),
    .up_anchor_req   (up_anchor_req),
    .anchor_en       (anchor_en),
    .anchor_timeout  (anchor_timeout)
  );

  // Expected outputs from the model
  logic [Ports-1:0][Vcs-1:0] exp_vc_alloc_grant;
  logic [Ports-1:0] exp_sw_grant_valid;
  logic [Ports-1:0][1:0] exp_sw_grant_vc;
  logic [Ports-1:0][Vcs-1:0] exp_out_vc_alloc;
  logic [Ports-1:0][Vcs-1:0][2:0] exp_out_vc_alloc_in;
  logic [Ports-1:0] exp_out_grant_valid;
  logic [Ports-1:0][1:0] exp_out_grant_vc;
  logic [Ports-1:0][2:0] exp_out_grant_in;
  logic [Ports-1:0] exp_out_grant_head;
  logic [Ports-1:0] exp_out_grant_tail;
  logic [Ports-1:0][NumBulkVcs-1:0] exp_up_anchor_req;

  // Requests as the checks see them, from the inputs alone
  bit nonspec[Ports][Vcs];
  bit spec[Ports][Vcs];
  int key[Ports][Vcs];
  int top_key[Ports];
  int crit_requests[Ports];

  // Fairness counters
  int va_wait[Ports][Vcs];
  int input_wait[Ports][Vcs];
  int input_wait_key[Ports][Vcs];
  int crit_wait[Ports][Vcs];
  int bulk_wait[Ports][Vcs];
  bit anchor_en_before;

  gx_alloc_env env;
  longint cycle;
  longint cycles;
  int resets;
  int reset_index;
  longint reset_at;
  int reset_length;
  bit checking;
  longint idle_cycles;
  longint checked_cycles;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Under Verilator the functions marked no_inline_task stay calls. Inlined into every
  // unrolled loop iteration they made the C++ too large to compile in minutes.
  function automatic string port_name(int port);
    /*verilator no_inline_task*/
    case (port)
      0: return "north";
      1: return "east";
      2: return "south";
      3: return "west";
      4: return "local";
      default: return $sformatf("port%0d", port);
    endcase
  endfunction

  // Inputs of one cycle as a short table, for failure reports
  function automatic void show_inputs();
    /*verilator no_inline_task*/
    $display("  cycle %0d inputs:", cycle);
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < Vcs; v++) begin
        if (!in_valid[i][v] && !in_active[i][v]) continue;
        $display("    in %s vc%0d valid %0b head %0b tail %0b active %0b tail_held %0b route %s",
                 port_name(i), v, in_valid[i][v], in_head[i][v], in_tail[i][v], in_active[i][v],
                 in_tail_held[i][v], port_name(int'(in_route[i][v])));
      end
    end
    for (int p = 0; p < Ports; p++) begin
      $display("    out %s credit %0d%0d%0d%0d free %b owned %b owners %s %s %s %s anchor_en %0b down_req %b anchor vc %0d",
               port_name(p), env.credit[p][0], env.credit[p][1], env.credit[p][2], env.credit[p][3],
               out_vc_free[p], out_vc_owned[p], port_name(int'(out_vc_owner[p][0])),
               port_name(int'(out_vc_owner[p][1])), port_name(int'(out_vc_owner[p][2])),
               port_name(int'(out_vc_owner[p][3])), anchor_en[p], down_anchor_req[p],
               alloc_ref_anchor(p));
    end
    $display("    anchor_timeout %0d", anchor_timeout);
  endfunction

  // Both sets of outputs of one cycle, for failure reports
  function automatic void show_outputs();
    /*verilator no_inline_task*/
    $display("  outputs (expected / seen):");
    for (int i = 0; i < Ports; i++)
      $display("    in %s vc_alloc_grant %b / %b sw_grant %0b vc%0d / %0b vc%0d up_anchor_req %b / %b",
               port_name(i), exp_vc_alloc_grant[i], vc_alloc_grant[i], exp_sw_grant_valid[i],
               exp_sw_grant_vc[i], sw_grant_valid[i], sw_grant_vc[i], exp_up_anchor_req[i],
               up_anchor_req[i]);
    for (int p = 0; p < Ports; p++)
      $display("    out %s vc_alloc %b / %b grant %0b vc%0d from %s head %0b tail %0b / %0b vc%0d from %s head %0b tail %0b",
               port_name(p), exp_out_vc_alloc[p], out_vc_alloc[p], exp_out_grant_valid[p],
               exp_out_grant_vc[p], port_name(int'(exp_out_grant_in[p])), exp_out_grant_head[p],
               exp_out_grant_tail[p], out_grant_valid[p], out_grant_vc[p],
               port_name(int'(out_grant_in[p])), out_grant_head[p], out_grant_tail[p]);
  endfunction

  function automatic void mismatch(string what, int port, longint expected, longint seen);
    /*verilator no_inline_task*/
    show_inputs();
    show_outputs();
    $fatal(1, "cycle %0d: %s[%s] expected %0d, seen %0d", cycle, what, port_name(port), expected,
           seen);
  endfunction

  function automatic void violation(string what);
    /*verilator no_inline_task*/
    show_inputs();
    $fatal(1, "cycle %0d: %s", cycle, what);
  endfunction

  // Drive the DUT from the environment
  function automatic void drive();
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < Vcs; v++) begin
        int front = env.fifo[i][v].size() > 0 ? env.fifo[i][v][0] : 0;
        int route;
        in_valid[i][v] = env.fifo[i][v].size() > 0;
        in_head[i][v] = in_valid[i][v] && gx_alloc_env::flit_head(front);
        in_tail[i][v] = in_valid[i][v] && gx_alloc_env::flit_tail(front);
        in_active[i][v] = env.active[i][v];
        in_tail_held[i][v] = env.tail_held(i, v);
        if (in_head[i][v]) route = gx_alloc_env::flit_route(front);
        else if (env.active[i][v]) route = env.latched[i][v];
        else route = $urandom_range(Local, 0);
        env.route_now[i][v] = route;
        in_route[i][v] = gx_port_e'(route);
      end
    end
    for (int p = 0; p < Ports; p++) begin
      for (int v = 0; v < Vcs; v++) begin
        int owner = env.owned[p][v] ? env.owner[p][v] : $urandom_range(Local, 0);
        env.owner_now[p][v] = owner;
        out_credit_avail[p][v] = env.credit[p][v] > 0;
        out_vc_free[p][v] = !env.owned[p][v] && env.credit[p][v] == Depth;
        out_vc_owned[p][v] = env.owned[p][v];
        out_vc_owner[p][v] = gx_port_e'(owner);
      end
      down_anchor_req[p] = {env.down_req[p][1], env.down_req[p][0]};
      anchor_en[p] = env.anchor_en[p];
    end
    anchor_timeout = AnchorTimeoutWidth'(env.anchor_timeout);
  endfunction

  // Ask the model for this cycle
  // The model returns each field in the low bits of a DPI word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void predict();
    int unsigned vc_alloc_word;
    int unsigned sw_valid_word;
    int unsigned sw_vc_word;
    int unsigned alloc_word;
    longint unsigned alloc_in_word;
    int unsigned grant_valid_word;
    int unsigned grant_vc_word;
    int unsigned grant_in_word;
    int unsigned grant_head_word;
    int unsigned grant_tail_word;
    int unsigned up_word;
    int error;
    error = alloc_ref_eval(
        32'(in_valid), 32'(in_head), 32'(in_tail), 32'(in_active), 32'(in_tail_held),
        64'(in_route), 32'(out_credit_avail), 32'(out_vc_free), 32'(out_vc_owned),
        64'(out_vc_owner), 32'(down_anchor_req), 32'(anchor_en), 32'(anchor_timeout),
        vc_alloc_word, sw_valid_word, sw_vc_word, alloc_word, alloc_in_word, grant_valid_word,
        grant_vc_word, grant_in_word, grant_head_word, grant_tail_word, up_word);
    if (error != 0) violation("the model found two candidates for one output VC (environment fault)");
    exp_vc_alloc_grant = vc_alloc_word[Ports*Vcs-1:0];
    exp_sw_grant_valid = sw_valid_word[Ports-1:0];
    exp_sw_grant_vc = sw_vc_word[2*Ports-1:0];
    exp_out_vc_alloc = alloc_word[Ports*Vcs-1:0];
    exp_out_vc_alloc_in = alloc_in_word[3*Ports*Vcs-1:0];
    exp_out_grant_valid = grant_valid_word[Ports-1:0];
    exp_out_grant_vc = grant_vc_word[2*Ports-1:0];
    exp_out_grant_in = grant_in_word[3*Ports-1:0];
    exp_out_grant_head = grant_head_word[Ports-1:0];
    exp_out_grant_tail = grant_tail_word[Ports-1:0];
    exp_up_anchor_req = up_word[2*Ports-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Exact comparison. Fields behind a low valid bit are not compared.
  function automatic void compare();
    for (int i = 0; i < Ports; i++) begin
      if (vc_alloc_grant[i] !== exp_vc_alloc_grant[i])
        mismatch("vc_alloc_grant (bit per VC)", i, 64'(exp_vc_alloc_grant[i]), 64'(vc_alloc_grant[i]));
      if (sw_grant_valid[i] !== exp_sw_grant_valid[i])
        mismatch("sw_grant_valid", i, 64'(exp_sw_grant_valid[i]), 64'(sw_grant_valid[i]));
      if (exp_sw_grant_valid[i] && sw_grant_vc[i] !== exp_sw_grant_vc[i])
        mismatch("sw_grant_vc", i, 64'(exp_sw_grant_vc[i]), 64'(sw_grant_vc[i]));
      if (up_anchor_req[i] !== exp_up_anchor_req[i])
        mismatch("up_anchor_req (bit per bulk VC)", i, 64'(exp_up_anchor_req[i]), 64'(up_anchor_req[i]));
    end

    for (int p = 0; p < Ports; p++) begin
      if (out_vc_alloc[p] !== exp_out_vc_alloc[p])
        mismatch("out_vc_alloc (bit per VC)", p, 64'(exp_out_vc_alloc[p]), 64'(out_vc_alloc[p]));
      for (int v = 0; v < Vcs; v++)
        if (exp_out_vc_alloc[p][v] && out_vc_alloc_in[p][v] !== exp_out_vc_alloc_in[p][v])
          mismatch($sformatf("out_vc_alloc_in vc%0d", v), p, 64'(exp_out_vc_alloc_in[p][v]),
                   64'(out_vc_alloc_in[p][v]));
      if (out_grant_valid[p] !== exp_out_grant_valid[p])
        mismatch("out_grant_valid", p, 64'(exp_out_grant_valid[p]), 64'(out_grant_valid[p]));
      if (exp_out_grant_valid[p]) begin
        if (out_grant_vc[p] !== exp_out_grant_vc[p])
          mismatch("out_grant_vc", p, 64'(exp_out_grant_vc[p]), 64'(out_grant_vc[p]));
        if (out_grant_in[p] !== exp_out_grant_in[p])
          mismatch("out_grant_in", p, 64'(exp_out_grant_in[p]), 64'(out_grant_in[p]));
        if (out_grant_head[p] !== exp_out_grant_head[p])
          mismatch("out_grant_head", p, 64'(exp_out_grant_head[p]), 64'(out_grant_head[p]));
        if (out_grant_tail[p] !== exp_out_grant_tail[p])
          mismatch("out_grant_tail", p, 64'(exp_out_grant_tail[p]), 64'(out_grant_tail[p]));
      end
    end
  endfunction

  // Anchor in force at an output, taken from the model as the anchor state is not a port
  function automatic int in_force(int p);
    return alloc_ref_in_force(p, 32'(down_anchor_req), 32'(anchor_en), 32'(out_vc_owned));
  endfunction

  // Requests and keys seen by the checks. The anchored key is the one
  // input they take from the model, as the anchor state is not a port.
  function automatic void classify();
    for (int i = 0; i < Ports; i++) begin
      top_key[i] = KeyNone;
      crit_requests[i] = 0;
      for (int v = 0; v < Vcs; v++) begin
        int p = env.route_now[i][v];
        nonspec[i][v] = in_valid[i][v] && in_active[i][v] && env.credit[p][v] > 0;
        spec[i][v] = in_valid[i][v] && in_head[i][v] && !in_active[i][v] && !env.owned[p][v] &&
            env.credit[p][v] == Depth;
        if (!nonspec[i][v] && !spec[i][v]) key[i][v] = KeyNone;
        else if (v % 2 == 0) key[i][v] = KeyCrit;
        else if (nonspec[i][v] && in_force(p) == v) key[i][v] = KeyAnchored;
        else if (nonspec[i][v]) key[i][v] = KeyNonspec;
        else key[i][v] = KeySpec;
        if (key[i][v] > top_key[i]) top_key[i] = key[i][v];
        if (key[i][v] == KeyCrit) crit_requests[i]++;
      end
    end
  endfunction

  function automatic bit candidate(int i, int v);
    return nonspec[i][v] || (spec[i][v] && vc_alloc_grant[i][v]);
  endfunction

  // Spec-level checks on the DUT's outputs, independent of the model
  function automatic void check_properties();
    int grants_at_input[Ports];
    int requests_at_input[Ports];
    bit any_crit = 1'b0;
    bit anchor_off = 1'b1;

    foreach (grants_at_input[i]) grants_at_input[i] = 0;
    for (int i = 0; i < Ports; i++) begin
      requests_at_input[i] = 0;
      for (int v = 0; v < Vcs; v++) if (key[i][v] != KeyNone) requests_at_input[i]++;
      if (crit_requests[i] > 0) any_crit = 1'b1;
      if (anchor_en[i]) anchor_off = 1'b0;
    end
    if (anchor_en_before) anchor_off = 1'b0;

    // Output grants
    for (int p = 0; p < Ports; p++) begin
      int i;
      int v;
      if (!out_grant_valid[p]) continue;
      i = int'(out_grant_in[p]);
      v = int'(out_grant_vc[p]);
      if (i >= Ports) violation($sformatf("output %s granted input %0d", port_name(p), i));
      grants_at_input[i]++;
      if (!sw_grant_valid[i] || int'(sw_grant_vc[i]) != v)
        violation($sformatf("output %s grant of %s vc%0d has no matching switch grant", port_name(p),
                            port_name(i), v));
      if (env.route_now[i][v] != p)
        violation($sformatf("output %s granted %s vc%0d, which routes to %s", port_name(p),
                            port_name(i), v, port_name(env.route_now[i][v])));
      if (!candidate(i, v))
        violation($sformatf("output %s granted %s vc%0d, which has no eligible request",
                            port_name(p), port_name(i), v));
      if (env.credit[p][v] == 0)
        violation($sformatf("switch grant on output %s vc%0d without a credit", port_name(p), v));
      if (!in_active[i][v] && !vc_alloc_grant[i][v])
        violation($sformatf("speculative grant of %s vc%0d without VC allocation", port_name(i), v));
      if (in_head[i][v] && env.credit[p][v] != Depth)
        violation($sformatf("head sent on output %s vc%0d with %0d credits", port_name(p), v,
                            env.credit[p][v]));
      if (out_grant_head[p] != in_head[i][v] || out_grant_tail[p] != in_tail[i][v])
        violation($sformatf("output %s head or tail flag differs from the flit", port_name(p)));
    end
    for (int i = 0; i < Ports; i++)
      if (sw_grant_valid[i] && grants_at_input[i] != 1)
        violation($sformatf("input %s has a switch grant and %0d output grants", port_name(i),
                            grants_at_input[i]));

    // VC allocation
    for (int p = 0; p < Ports; p++) begin
      for (int v = 0; v < Vcs; v++) begin
        int winners = 0;
        for (int i = 0; i < Ports; i++) begin
          if (!vc_alloc_grant[i][v] || env.route_now[i][v] != p) continue;
          winners++;
          if (int'(out_vc_alloc_in[p][v]) != i)
            violation($sformatf("output %s vc%0d allocated to %s but names %s", port_name(p), v,
                                port_name(i), port_name(int'(out_vc_alloc_in[p][v]))));
          if (!spec[i][v])
            violation($sformatf("VC allocation of output %s vc%0d to %s, which does not request it",
                                port_name(p), v, port_name(i)));
        end
        if (winners > 1)
          violation($sformatf("output %s vc%0d allocated to %0d inputs", port_name(p), v, winners));
        if (out_vc_alloc[p][v] != (winners == 1))
          violation($sformatf("out_vc_alloc of output %s vc%0d disagrees with the input grants",
                              port_name(p), v));
        if (winners > 0 && (env.owned[p][v] || env.credit[p][v] != Depth))
          violation($sformatf("output %s vc%0d allocated while owned or with %0d credits",
                              port_name(p), v, env.credit[p][v]));
      end
    end

    // Priority at the input stage
    for (int i = 0; i < Ports; i++) begin
      int v;
      if (!sw_grant_valid[i]) continue;
      v = int'(sw_grant_vc[i]);
      if (key[i][v] != top_key[i])
        violation($sformatf("input %s granted vc%0d with key %0d while key %0d was eligible",
                            port_name(i), v, key[i][v], top_key[i]));
    end

    // Priority and work conservation at the output stage. An input whose
    // only request is a candidate for p, or whose only critical request is,
    // makes p grant, and grant a critical flit in the second case.
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < Vcs; v++) begin
        int p = env.route_now[i][v];
        if (!candidate(i, v)) continue;
        if (requests_at_input[i] == 1 && !out_grant_valid[p])
          violation($sformatf("output %s idle while %s vc%0d was its only candidate", port_name(p),
                              port_name(i), v));
        if (key[i][v] == KeyCrit && crit_requests[i] == 1 &&
            !(out_grant_valid[p] && out_grant_vc[p] % 2 == 0))
          violation($sformatf("output %s did not grant critical %s vc%0d", port_name(p),
                              port_name(i), v));
        if (key[i][v] == KeyAnchored && top_key[i] == KeyAnchored && v == in_force(p)) begin
          bit other_anchored = key[i][v^2] == KeyAnchored;
          if (!other_anchored && !(out_grant_valid[p] &&
                                   (out_grant_vc[p] % 2 == 0 || int'(out_grant_vc[p]) == v)))
            violation($sformatf("output %s passed over anchored %s vc%0d", port_name(p),
                                port_name(i), v));
        end
      end
    end

    // Round-robin bounds
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < Vcs; v++) begin
        int p = env.route_now[i][v];
        bit granted = sw_grant_valid[i] && int'(sw_grant_vc[i]) == v;

        if (!in_valid[i][v] || !in_head[i][v] || in_active[i][v] || vc_alloc_grant[i][v])
          va_wait[i][v] = 0;
        else if (spec[i][v] && out_vc_alloc[p][v]) va_wait[i][v]++;
        if (va_wait[i][v] > Ports - 1)
          violation($sformatf("%s vc%0d lost VC allocation of output %s %0d times in a row",
                              port_name(i), v, port_name(p), va_wait[i][v]));

        // Non-speculative bulk requests stay with the bulk VC granted last, which keeps them
        // for at most one packet. An anchored request loses at most once in a row. A wait
        // starts again when the request changes key, because each key has its own limit.
        if (key[i][v] == KeyNone || key[i][v] != top_key[i] || granted ||
            key[i][v] != input_wait_key[i][v])
          input_wait[i][v] = 0;
        else if (sw_grant_valid[i]) input_wait[i][v]++;
        if (input_wait[i][v] > ((v % 2 == 1 && key[i][v] == KeyNonspec) ? MaxPacketFlits : 1))
          violation($sformatf("input %s passed over vc%0d %0d times within one key", port_name(i), v,
                              input_wait[i][v]));
        input_wait_key[i][v] = key[i][v];

        if (v % 2 == 0) begin
          if (!nonspec[i][v] || granted) crit_wait[i][v] = 0;
          else crit_wait[i][v]++;
          if (crit_wait[i][v] >= CritWaitLimit)
            violation($sformatf("critical %s vc%0d waited %0d cycles", port_name(i), v,
                                crit_wait[i][v]));
        end else begin
          if (!nonspec[i][v] || granted || any_crit || !anchor_off) bulk_wait[i][v] = 0;
          else bulk_wait[i][v]++;
          if (bulk_wait[i][v] >= BulkWaitLimit)
            violation($sformatf("bulk %s vc%0d waited %0d cycles with no critical or anchored flit",
                                port_name(i), v, bulk_wait[i][v]));
        end
      end
    end
  endfunction

  function automatic void clear_fairness();
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < Vcs; v++) begin
        va_wait[i][v] = 0;
        input_wait[i][v] = 0;
        input_wait_key[i][v] = KeyNone;
        crit_wait[i][v] = 0;
        bulk_wait[i][v] = 0;
      end
    end
  endfunction

  function automatic bit any_grant();
    return |sw_grant_valid;
  endfunction

  initial begin
    string mode_name;
    int anchoring;
    gx_alloc_env::mode_e mode;

    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "mixed";
    if (!$value$plusargs("anchor=%d", anchoring)) anchoring = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("resets=%d", resets)) resets = 1;
    case (mode_name)
      "uniform": mode = gx_alloc_env::ModeUniform;
      "contention": mode = gx_alloc_env::ModeContention;
      "critical": mode = gx_alloc_env::ModeCritical;
      "mixed": mode = gx_alloc_env::ModeMixed;
      default: $fatal(1, "unknown mode '%s'", mode_name);
    endcase

    env = new(Depth, mode, anchoring != 0);
    env.draw_settings();
    cycle = 0;
    checking = 1'b0;
    idle_cycles = 0;
    checked_cycles = 0;
    anchor_en_before = 1'b0;
    reset_index = 1;
    reset_at = cycles / (longint'(resets) + 1) + longint'($urandom_range(200, 0));
    reset_length = $urandom_range(5, 1);
    clear_fairness();
    alloc_ref_reset();
    rst_n = 1'b0;
    drive();

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (checking) begin
        classify();
        predict();
        compare();
        check_properties();
        checked_cycles++;
        if (any_grant() || !env.waiting()) idle_cycles = 0;
        else idle_cycles++;
        if (idle_cycles > longint'(ProgressLimit))
          violation($sformatf("no switch grant for %0d cycles with flits waiting", idle_cycles));
      end

      @(posedge clk);
      #1;
      anchor_en_before = |anchor_en;
      if (rst_n && checking) begin
        env.apply(exp_vc_alloc_grant, exp_out_grant_valid, exp_out_grant_vc, exp_out_grant_in);
        alloc_ref_commit();
      end

      // Reset at start and in mid-traffic
      if (cycle == 3) rst_n = 1'b1;
      if (cycle == reset_at + longint'(reset_length)) begin
        rst_n = 1'b1;
        reset_index++;
        if (reset_index <= resets)
          reset_at = cycles * reset_index / (longint'(resets) + 1) + longint'($urandom_range(200, 0));
        reset_length = $urandom_range(5, 1);
      end
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        env.draw_settings();
      end
      if (!rst_n) begin
        env.reset();
        alloc_ref_reset();
        clear_fairness();
      end
      if (cycle >= 1) checking = 1'b1;
      env.advance();
      if (!rst_n) env.reset();
      drive();
    end

    if (alloc_ref_count(CountGrants) == 0) $fatal(1, "no switch grant was checked");
    if (anchoring != 0 && alloc_ref_count(CountAnchorSet) == 0)
      $fatal(1, "no anchor was set, so anchoring went untested");
    $display(
        "alloc: %0d cycles, %0d switch grants and %0d VC allocations checked, keys crit %0d anchored %0d nonspec %0d spec %0d, anchors %0d (released by tail %0d, timeout %0d, disable %0d), upstream request cycles %0d",
        checked_cycles, alloc_ref_count(CountGrants), alloc_ref_count(CountVcAllocs),
        alloc_ref_count(CountKeyCrit), alloc_ref_count(CountKeyAnchored),
        alloc_ref_count(CountKeyNonspec), alloc_ref_count(CountKeySpec),
        alloc_ref_count(CountAnchorSet), alloc_ref_count(CountReleaseTail),
        alloc_ref_count(CountReleaseTimeout), alloc_ref_count(CountReleaseDisable),
        alloc_ref_count(CountUpAnchor));
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000;
    #((limit + 100) * ClockPeriod);
    $fatal(1, "watchdog: the run did not end within %0d cycles", limit + 100);
  end
endmodule
