  // Stray responses: R and B with IDs that have nothing outstanding, each dropped and counted

  task automatic send_strays(int targets[$], int count);
    /*verilator no_inline_task*/
    bit busy;
    foreach (targets[i]) begin
      stray_r_count[targets[i]] = count;
      stray_b_count[targets[i]] = count;
    end
    do begin
      @(posedge clk);
      busy = 0;
      foreach (targets[i]) begin
        busy |= stray_r_count[targets[i]] != 0 || stray_b_count[targets[i]] != 0
                || !subordinate_idle[targets[i]];
      end
    end while (busy);

    // An event reaches the log a few cycles of either clock after its handshake
    repeat (40) @(posedge clk);
  endtask

  // The model counts the strays as they are taken, and this compares the read count with the
  // sum that the test expects as well
  task automatic check_stray_count(string phase, int expected);
    /*verilator no_inline_task*/
    int count;
    $display("%s: ERR_COUNT_PROTO expected %0d", phase, expected);
    apb_read('h044, count);
    if (count != expected) begin
      fail($sformatf("%s: ERR_COUNT_PROTO %0d, expected %0d", phase, count, expected));
    end
    check_error_log(phase);
  endtask

  task automatic clear_error_log();
    /*verilator no_inline_task*/
    apb_write('h048, 3);
    apb_write('h020, 7);
    apb_write('h024, 4);
  endtask

  task automatic run_stray();
    /*verilator no_inline_task*/
    string mode;
    int cycles;
    int all[$];
    if (!$value$plusargs("stray=%s", mode)) mode = "one";
    if (!$value$plusargs("stray_cycles=%d", cycles)) cycles = 400;
    for (int node = 0; node < Nodes; node++) all.push_back(node);

    case (mode)
      // Each target alone: an R with RLAST and a B, in two consecutive port cycles
      "one": begin
        foreach (all[i]) begin
          int one[$];
          one.push_back(all[i]);
          clear_error_log();
          send_strays(one, 2);
          check_stray_count($sformatf("target %0d alone", all[i]), 4);
        end
      end

      // Every target at once, one R and one B, then two of each back to back
      "all": begin
        clear_error_log();
        send_strays(all, 1);
        check_stray_count("one of each at every target", 2 * Nodes);
        send_strays(all, 2);
        check_stray_count("two of each at every target", 6 * Nodes);
      end

      // An R and a B in every port cycle at every target. The count saturates at 0xFFFF, so
      // the stretch must stay below that.
      "flood": begin
        if (2 * cycles * Nodes >= 'hFFFF) fail("stray flood: the count would saturate");
        clear_error_log();
        stray_flood = 1;
        send_strays(all, cycles);
        stray_flood = 0;
        check_stray_count($sformatf("%0d of each at every target", cycles), 2 * cycles * Nodes);
      end

      default: fail($sformatf("unknown stray mode '%s'", mode));
    endcase

    // Traffic after the strays
    program_random_map();
    start_random(8);
    wait_idle("traffic after the strays");
    check_error_log("traffic after the strays");
  endtask
