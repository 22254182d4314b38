// ============================================================================
// tb_rst_sync.sv : Reset synchronizer unit test
// ============================================================================

module tb_rst_sync;

  localparam string Name = "tb_rst_sync";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 5_000;

  logic       clk;
  logic       rst_n;
  int         errors;

  logic [2:0] tmr2_copy_n;
  logic       tmr2_n;
  logic [2:0] tmr3_copy_n;
  logic       tmr3_n;
  logic [2:0] single_copy_n;
  logic       single_n;

  // Forced values must be static
  logic [1:0] upset_chain;
  logic [2:0] upset_chain3;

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

  // Reset assertion and release, counting edges to each release
  task automatic check_release(input bit late);
    int edges;
    int released_tmr2;
    int released_tmr3;
    int released_single;

    // Assert between edges: every output drops at once
    @(posedge clk);
    #(ClockPeriod / 3);
    rst_n = 1'b0;
    #1;
    expect_equal("async assert", 32'(all_outputs()), 0);
    repeat (2) @(posedge clk);
    #(ClockPeriod / 3);
    expect_equal("held in reset", 32'(all_outputs()), 0);

    // Release early or late in the cycle
    @(posedge clk);
    if (late) begin
      #(ClockPeriod * 3 / 4);
    end else begin
      #(ClockPeriod / 4);
    end
    rst_n           = 1'b1;
    released_tmr2   = 0;
    released_tmr3   = 0;
    released_single = 0;
    for (edges = 1; edges <= 5; edges++) begin
      @(posedge clk);
      #1;
      if (released_tmr2 == 0 && tmr2_n === 1'b1) released_tmr2 = edges;
      if (released_tmr3 == 0 && tmr3_n === 1'b1) released_tmr3 = edges;
      if (released_single == 0 && single_n === 1'b1) released_single = edges;
      expect_equal("tmr2 copies agree", 32'(tmr2_copy_n), 32'({3{tmr2_n}}));
      expect_equal("tmr3 copies agree", 32'(tmr3_copy_n), 32'({3{tmr3_n}}));
      expect_equal("single copies agree", 32'(single_copy_n), 32'({3{single_n}}));
    end
    expect_equal("tmr2 release edge", released_tmr2, 2);
    expect_equal("tmr3 release edge", released_tmr3, 3);
    expect_equal("single release edge", released_single, 2);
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

    // One chain flop upset to 0 after release: its copy drops for one cycle
    // as the 0 moves through, the voted reset stays released
    @(posedge clk);
    #(ClockPeriod / 4);
    upset_chain = 2'b00;
    force u_tmr2.g_tmr.chain1_q = upset_chain;
    #1 release u_tmr2.g_tmr.chain1_q;
    expect_equal("upset copy drops", 32'(tmr2_copy_n), 32'(3'b101));
    expect_equal("upset voted held", 32'(tmr2_n), 1);
    for (int cycle = 0; cycle < 4; cycle++) begin
      @(posedge clk);
      #1;
      expect_equal("upset voted stays", 32'(tmr2_n), 1);
    end
    expect_equal("upset chain recovered", 32'(tmr2_copy_n), 32'(3'b111));

    // Upset in the first stage of a three-stage chain
    @(posedge clk);
    #(ClockPeriod / 4);
    upset_chain3 = 3'b110;
    force u_tmr3.g_tmr.chain2_q = upset_chain3;
    #1 release u_tmr3.g_tmr.chain2_q;
    for (int cycle = 0; cycle < 5; cycle++) begin
      expect_equal("stage upset voted stays", 32'(tmr3_n), 1);
      expect_equal("other copies stay", 32'(tmr3_copy_n[1:0]), 32'(2'b11));
      @(posedge clk);
      #1;
    end
    expect_equal("stage upset recovered", 32'(tmr3_copy_n), 32'(3'b111));

    // One chain upset to 1 during reset never releases the voted reset
    @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    #1;
    upset_chain = 2'b11;
    force u_tmr2.g_tmr.chain0_q = upset_chain;
    #1 release u_tmr2.g_tmr.chain0_q;
    expect_equal("early copy release", 32'(tmr2_copy_n), 32'(3'b001));
    expect_equal("voted stays in reset", 32'(tmr2_n), 0);
    @(posedge clk);
    #1;
    expect_equal("reset clears upset", 32'(tmr2_copy_n), 32'(3'b000));
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    expect_equal("released after upset", 32'(all_outputs()), 32'hFFF);

    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
