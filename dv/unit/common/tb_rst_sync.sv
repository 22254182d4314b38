// ============================================================================
// tb_rst_sync.sv : Reset synchronizer unit test
// ============================================================================

module tb_rst_sync;

  localparam string Name = "tb_rst_sync";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 5_000;

  localparam int SkewNone = 0;
  localparam int SkewLate = 1;
  localparam int SkewEarly = 2;

  logic       clk;
  logic       rst_n;
  int         errors;

  logic [2:0] tmr2_copy_n;
  logic       tmr2_n;
  logic [2:0] tmr3_copy_n;
  logic       tmr3_n;
  logic [2:0] single_copy_n;
  logic       single_n;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  pag_rst_sync #(
      .RAD_HARD(1'b1),
      .STAGES  (2)
  ) u_tmr2 (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .rst_copy_n_o(tmr2_copy_n),
      .rst_n_o     (tmr2_n)
  );

  pag_rst_sync #(
      .RAD_HARD(1'b1),
      .STAGES  (3)
  ) u_tmr3 (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .rst_copy_n_o(tmr3_copy_n),
      .rst_n_o     (tmr3_n)
  );

  pag_rst_sync #(
      .RAD_HARD(1'b0),
      .STAGES  (2)
  ) u_single (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .rst_copy_n_o(single_copy_n),
      .rst_n_o     (single_n)
  );

  task automatic expect_equal(input string what, input logic [31:0] actual,
                              input logic [31:0] expected);
    if (actual !== expected) begin
      errors++;
      $error("%s: got %h, expected %h", what, actual, expected);
    end
  endtask

  // Output of every instance as {copies, voted} in one word
  function automatic logic [11:0] all_outputs();
    return {tmr2_copy_n, tmr2_n, tmr3_copy_n, tmr3_n, single_copy_n, single_n};
  endfunction

  // ==========================================================================
  // Chain flops set in place
  // ==========================================================================
  // Depth 2 is u_tmr2 and 3 is u_tmr3
  function automatic logic chain_flop(input int depth, input int chain, input int stage);
    if (depth == 2) begin
      case (chain)
        0: return u_tmr2.g_tmr.chain0_q[stage];
        1: return u_tmr2.g_tmr.chain1_q[stage];
        default: return u_tmr2.g_tmr.chain2_q[stage];
      endcase
    end
    case (chain)
      0: return u_tmr3.g_tmr.chain0_q[stage];
      1: return u_tmr3.g_tmr.chain1_q[stage];
      default: return u_tmr3.g_tmr.chain2_q[stage];
    endcase
  endfunction

  task automatic deposit(input int depth, input int chain, input int stage, input logic value);
    if (depth == 2) begin
      case (chain)
        0: u_tmr2.g_tmr.chain0_q[stage] = value;
        1: u_tmr2.g_tmr.chain1_q[stage] = value;
        default: u_tmr2.g_tmr.chain2_q[stage] = value;
      endcase
    end else begin
      case (chain)
        0: u_tmr3.g_tmr.chain0_q[stage] = value;
        1: u_tmr3.g_tmr.chain1_q[stage] = value;
        default: u_tmr3.g_tmr.chain2_q[stage] = value;
      endcase
    end
  endtask

  function automatic logic [2:0] copies_of(input int depth);
    return (depth == 2) ? tmr2_copy_n : tmr3_copy_n;
  endfunction

  function automatic logic voted_of(input int depth);
    return (depth == 2) ? tmr2_n : tmr3_n;
  endfunction

  // ==========================================================================
  // Release
  // ==========================================================================
  // The outputs change only at clock edges and deposits, so a sample just
  // after each of them sees every value they take. In every sample the three
  // copies of each instance are equal and equal the voted reset.
  task automatic expect_copies_equal(input string when);
    expect_equal({"tmr2 copies agree ", when}, 32'(tmr2_copy_n), 32'({3{tmr2_n}}));
    expect_equal({"tmr3 copies agree ", when}, 32'(tmr3_copy_n), 32'({3{tmr3_n}}));
    expect_equal({"single copies agree ", when}, 32'(single_copy_n), 32'({3{single_n}}));
  endtask

  // rst_n rises early or late in the cycle. With a skew, the first stage of
  // one chain in both instances misses edge 1 or has taken the release
  // before it. Edge 1 is the first edge at which rst_n is high.
  task automatic check_release(input bit late, input int skew = SkewNone, input int chain = 0);
    string what;
    int    released_tmr2;
    int    released_tmr3;
    int    released_single;
    what = $sformatf("(skew %0d chain %0d)", skew, chain);

    // Assert between edges: every output drops at once
    @(posedge clk);
    #(ClockPeriod / 3);
    rst_n = 1'b0;
    #1;
    expect_equal("async assert", 32'(all_outputs()), 0);
    repeat (2) @(posedge clk);
    #(ClockPeriod / 3);
    expect_equal("held in reset", 32'(all_outputs()), 0);

    @(posedge clk);
    if (late) begin
      #(ClockPeriod * 3 / 4);
    end else begin
      #(ClockPeriod / 4);
    end
    rst_n = 1'b1;
    if (skew == SkewEarly) begin
      #1;
      deposit(2, chain, 0, 1'b1);
      deposit(3, chain, 0, 1'b1);
      #1;
      expect_copies_equal({"after the early stage ", what});
    end
    released_tmr2   = 0;
    released_tmr3   = 0;
    released_single = 0;
    for (int edges = 1; edges <= 6; edges++) begin
      @(posedge clk);
      #1;
      expect_copies_equal($sformatf("at edge %0d %s", edges, what));
      if (released_tmr2 == 0 && tmr2_n === 1'b1) released_tmr2 = edges;
      if (released_tmr3 == 0 && tmr3_n === 1'b1) released_tmr3 = edges;
      if (released_single == 0 && single_n === 1'b1) released_single = edges;
      if (edges == 1 && skew == SkewLate) begin
        deposit(2, chain, 0, 1'b0);
        deposit(3, chain, 0, 1'b0);
        #1;
        expect_copies_equal({"after the late stage ", what});
      end
    end
    expect_equal({"tmr2 release edge ", what}, released_tmr2, 2);
    expect_equal({"tmr3 release edge ", what}, released_tmr3, 3);
    expect_equal({"single release edge ", what}, released_single, 2);
  endtask

  // ==========================================================================
  // One flop flipped
  // ==========================================================================
  // Released: a flip of a stage before the last is outvoted and reaches no
  // copy. A flip of the last stage of chain n drops copy n alone, until the
  // next edge reloads the vote. The voted reset never moves.
  task automatic check_flip_released(input int depth, input int chain, input int stage);
    string what;
    what   = $sformatf("tmr%0d chain %0d stage %0d flipped after release", depth, chain, stage);
    @(posedge clk);
    #(ClockPeriod / 4);
    expect_equal({what, ", before"}, 32'(all_outputs()), 32'hFFF);
    deposit(depth, chain, stage, ~chain_flop(depth, chain, stage));
    #1;
    if (stage == depth - 1) begin
      expect_equal({what, ", copies at once"}, 32'(copies_of(depth)),
                   32'(3'b111 & ~(3'b001 << chain)));
    end else begin
      expect_equal({what, ", copies at once"}, 32'(copies_of(depth)), 32'(3'b111));
    end
    expect_equal({what, ", voted at once"}, 32'(voted_of(depth)), 1);
    for (int edges = 1; edges <= depth + 1; edges++) begin
      @(posedge clk);
      #1;
      expect_equal($sformatf("%s, outputs at edge %0d", what, edges), 32'(all_outputs()),
                   32'hFFF);
    end
  endtask

  // In reset: a flip to 1 of a stage before the last reaches no copy. A flip
  // of the last stage of chain n releases copy n alone, until the next edge
  // clears it. The voted reset stays asserted.
  task automatic check_flip_in_reset(input int depth, input int chain, input int stage);
    string what;
    what   = $sformatf("tmr%0d chain %0d stage %0d flipped in reset", depth, chain, stage);
    @(posedge clk);
    #(ClockPeriod / 4);
    expect_equal({what, ", before"}, 32'(all_outputs()), 0);
    deposit(depth, chain, stage, 1'b1);
    #1;
    if (stage == depth - 1) begin
      expect_equal({what, ", copies at once"}, 32'(copies_of(depth)), 32'(3'b001 << chain));
    end else begin
      expect_equal({what, ", copies at once"}, 32'(copies_of(depth)), 0);
    end
    expect_equal({what, ", voted at once"}, 32'(voted_of(depth)), 0);
    for (int edges = 1; edges <= 2; edges++) begin
      @(posedge clk);
      #1;
      expect_equal($sformatf("%s, outputs at edge %0d", what, edges), 32'(all_outputs()), 0);
    end
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    errors = 0;
    rst_n  = 1'b0;

    // A random start state is cleared by the first edge at the latest
    @(posedge clk);
    #1;
    expect_equal("power-on reset", 32'(all_outputs()), 0);

    check_release(1'b0);
    check_release(1'b1);

    // One first stage skewed each way
    for (int chain = 0; chain < 3; chain++) begin
      check_release(1'b0, SkewLate, chain);
      check_release(1'b1, SkewEarly, chain);
    end

    for (int depth = 2; depth <= 3; depth++) begin
      for (int chain = 0; chain < 3; chain++) begin
        for (int stage = 0; stage < depth; stage++) begin
          check_flip_released(depth, chain, stage);
        end
      end
    end

    @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    for (int depth = 2; depth <= 3; depth++) begin
      for (int chain = 0; chain < 3; chain++) begin
        for (int stage = 0; stage < depth; stage++) begin
          check_flip_in_reset(depth, chain, stage);
        end
      end
    end
    check_release(1'b0);

    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
