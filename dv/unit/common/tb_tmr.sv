// ============================================================================
// tb_tmr.sv : TMR voter and register unit test
// ============================================================================

module tb_tmr;

  localparam string Name = "tb_tmr";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 20_000;
  localparam int Width = 8;
  localparam logic [Width-1:0] ResetValue = 8'hA5;

  logic             clk;
  int               errors;

  // Voter stimulus
  logic [Width-1:0] vote_a;
  logic [Width-1:0] vote_b;
  logic [Width-1:0] vote_c;
  logic [Width-1:0] vote_y;
  logic             vote_mismatch;

  // Register stimulus
  logic [      2:0] rst_n;
  logic             enable;
  logic [Width-1:0] data;
  logic [Width-1:0] tmr_q;
  logic             tmr_err;
  logic [Width-1:0] parity_q;
  logic             parity_err;

  // Forced values must be static
  logic [Width-1:0] upset_value;
  logic             upset_parity;

  // Parity errors as the monitor samples them
  int               parity_reports;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  always @(posedge clk) begin
    if (parity_err === 1'b1) begin
      parity_reports++;
    end
  end

  pag_tmr_vote #(
      .WIDTH(Width)
  ) u_vote (
      .a_i       (vote_a),
      .b_i       (vote_b),
      .c_i       (vote_c),
      .y_o       (vote_y),
      .mismatch_o(vote_mismatch)
  );

  pag_tmr_reg #(
      .WIDTH      (Width),
      .RESET_VALUE(ResetValue),
      .RAD_HARD   (1'b1)
  ) u_tmr (
      .clk    (clk),
      .rst_n_i(rst_n),
      .en_i   (enable),
      .d_i    (data),
      .q_o    (tmr_q),
      .err_o  (tmr_err)
  );

  pag_tmr_reg #(
      .WIDTH      (Width),
      .RESET_VALUE(ResetValue),
      .RAD_HARD   (1'b0)
  ) u_parity (
      .clk    (clk),
      .rst_n_i(rst_n),
      .en_i   (enable),
      .d_i    (data),
      .q_o    (parity_q),
      .err_o  (parity_err)
  );

  task automatic expect_equal(input string what, input logic [31:0] actual,
                              input logic [31:0] expected);
    if (actual !== expected) begin
      errors++;
      $error("%s: got %h, expected %h", what, actual, expected);
    end
  endtask

  // Inputs change away from the rising edge, so a deposit always lands
  // between two edges.
  task automatic next_cycle();
    @(posedge clk);
    #(ClockPeriod / 4);
  endtask

  task automatic write(input logic [Width-1:0] value);
    enable = 1'b1;
    data   = value;
    next_cycle();
    enable = 1'b0;
    data   = ~value;
  endtask

  // Overwrite one TMR copy between edges
  task automatic upset_copy(input int copy, input logic [Width-1:0] value);
    upset_value = value;
    case (copy)
      0: begin
        force u_tmr.g_tmr.copy0_q = upset_value;
        #1 release u_tmr.g_tmr.copy0_q;
      end
      1: begin
        force u_tmr.g_tmr.copy1_q = upset_value;
        #1 release u_tmr.g_tmr.copy1_q;
      end
      default: begin
        force u_tmr.g_tmr.copy2_q = upset_value;
        #1 release u_tmr.g_tmr.copy2_q;
      end
    endcase
  endtask

  // Force the output of one feedback voter across one edge
  task automatic upset_feedback(input int copy, input logic [Width-1:0] value);
    upset_value = value;
    case (copy)
      0: begin
        force u_tmr.g_tmr.feedback0 = upset_value;
        next_cycle();
        release u_tmr.g_tmr.feedback0;
      end
      1: begin
        force u_tmr.g_tmr.feedback1 = upset_value;
        next_cycle();
        release u_tmr.g_tmr.feedback1;
      end
      default: begin
        force u_tmr.g_tmr.feedback2 = upset_value;
        next_cycle();
        release u_tmr.g_tmr.feedback2;
      end
    endcase
  endtask

  function automatic logic [Width-1:0] copy_value(input int copy);
    case (copy)
      0:       return u_tmr.g_tmr.copy0_q;
      1:       return u_tmr.g_tmr.copy1_q;
      default: return u_tmr.g_tmr.copy2_q;
    endcase
  endfunction

  // ==========================================================================
  // Voter
  // ==========================================================================

  task automatic test_voter();
    logic [Width-1:0] expected;
    for (int trial = 0; trial < 2000; trial++) begin
      if (trial < 8) begin
        // Every pattern of one bit lane
        vote_a = {Width{trial[0]}};
        vote_b = {Width{trial[1]}};
        vote_c = {Width{trial[2]}};
      end else begin
        vote_a = Width'($urandom());
        vote_b = (trial % 3 == 0) ? vote_a : Width'($urandom());
        vote_c = (trial % 5 == 0) ? vote_a : Width'($urandom());
      end
      #1;
      for (int lane = 0; lane < Width; lane++) begin
        expected[lane] = (int'(vote_a[lane]) + int'(vote_b[lane]) + int'(vote_c[lane])) >= 2;
      end
      expect_equal("voter output", 32'(vote_y), 32'(expected));
      expect_equal("voter mismatch", 32'(vote_mismatch),
                   32'(!(vote_a == vote_b && vote_b == vote_c)));
    end
  endtask

  // ==========================================================================
  // Triplicated register
  // ==========================================================================

  task automatic test_tmr_register();
    logic [Width-1:0] value;
    logic [Width-1:0] wrong;

    // Write and hold
    for (int trial = 0; trial < 20; trial++) begin
      value = Width'($urandom());
      write(value);
      expect_equal("tmr write", 32'(tmr_q), 32'(value));
      next_cycle();
      next_cycle();
      expect_equal("tmr hold", 32'(tmr_q), 32'(value));
      expect_equal("tmr hold err", 32'(tmr_err), 0);
    end

    // One wrong copy: output stays, error flags, next edge repairs it
    for (int copy = 0; copy < 3; copy++) begin
      for (int lane = 0; lane < Width; lane++) begin
        value = Width'($urandom());
        write(value);
        wrong = value ^ (Width'(1) << lane);
        upset_copy(copy, wrong);
        expect_equal("upset copy value", 32'(copy_value(copy)), 32'(wrong));
        expect_equal("upset q", 32'(tmr_q), 32'(value));
        expect_equal("upset err", 32'(tmr_err), 1);
        next_cycle();
        expect_equal("repaired copy", 32'(copy_value(copy)), 32'(value));
        expect_equal("repaired q", 32'(tmr_q), 32'(value));
        expect_equal("repaired err", 32'(tmr_err), 0);
      end
    end

    // One feedback voter wrong for one edge: only its own copy takes the
    // wrong value, and the next edge repairs it
    for (int copy = 0; copy < 3; copy++) begin
      for (int lane = 0; lane < Width; lane++) begin
        value = Width'($urandom());
        write(value);
        wrong = value ^ (Width'(1) << lane);
        upset_feedback(copy, wrong);
        for (int other = 0; other < 3; other++) begin
          expect_equal($sformatf("voter %0d upset copy %0d", copy, other), 32'(copy_value(other)),
                       32'((other == copy) ? wrong : value));
        end
        expect_equal("voter upset q", 32'(tmr_q), 32'(value));
        expect_equal("voter upset err", 32'(tmr_err), 1);
        next_cycle();
        expect_equal("voter repaired copy", 32'(copy_value(copy)), 32'(value));
        expect_equal("voter repaired q", 32'(tmr_q), 32'(value));
        expect_equal("voter repaired err", 32'(tmr_err), 0);
      end
    end

    // Whole copy wrong while a write is pending
    value = Width'($urandom());
    write(value);
    upset_copy(1, ~value);
    expect_equal("upset q before write", 32'(tmr_q), 32'(value));
    enable = 1'b1;
    data   = value + 1;
    next_cycle();
    enable = 1'b0;
    expect_equal("write over upset", 32'(tmr_q), 32'(value + 1));
    expect_equal("write over upset err", 32'(tmr_err), 0);
    expect_equal("write over upset copy", 32'(copy_value(1)), 32'(value + 1));

    // Reset of one copy alone is out-voted and repaired after release
    for (int copy = 0; copy < 3; copy++) begin
      value = ~ResetValue;
      write(value);
      rst_n[copy] = 1'b0;
      #1;
      expect_equal("copy reset value", 32'(copy_value(copy)), 32'(ResetValue));
      expect_equal("copy reset q", 32'(tmr_q), 32'(value));
      expect_equal("copy reset err", 32'(tmr_err), 1);
      next_cycle();
      expect_equal("copy held in reset", 32'(copy_value(copy)), 32'(ResetValue));
      rst_n[copy] = 1'b1;
      next_cycle();
      expect_equal("copy after reset", 32'(copy_value(copy)), 32'(value));
      expect_equal("copy after reset err", 32'(tmr_err), 0);
    end
  endtask

  // ==========================================================================
  // Parity register
  // ==========================================================================

  task automatic test_parity_register();
    logic [Width-1:0] value;

    for (int lane = 0; lane <= Width; lane++) begin
      value = Width'($urandom());
      write(value);
      expect_equal("parity write", 32'(parity_q), 32'(value));
      expect_equal("parity write err", 32'(parity_err), 0);
      next_cycle();
      expect_equal("parity hold", 32'(parity_q), 32'(value));

      // Lane Width is the parity bit itself
      if (lane < Width) begin
        upset_value = value ^ (Width'(1) << lane);
        force u_parity.g_parity.copy0_q = upset_value;
        #1 release u_parity.g_parity.copy0_q;
        expect_equal("parity upset q", 32'(parity_q), 32'(upset_value));
      end else begin
        upset_parity = !u_parity.g_parity.parity_q;
        force u_parity.g_parity.parity_q = upset_parity;
        #1 release u_parity.g_parity.parity_q;
      end
      expect_equal("parity upset err", 32'(parity_err), 1);

      // Not corrected, but reported once: the flipped value stays until the
      // next write and the error is not raised again
      parity_reports = 0;
      repeat (5) next_cycle();
      expect_equal("parity reports of one flip", parity_reports, 1);
      expect_equal("parity err after report", 32'(parity_err), 0);
      if (lane < Width) begin
        expect_equal("parity value kept", 32'(parity_q), 32'(upset_value));
      end
      parity_reports = 0;
      write(value);
      expect_equal("parity rewrite err", 32'(parity_err), 0);
      repeat (2) next_cycle();
      expect_equal("parity reports after rewrite", parity_reports, 0);
    end

    // A flip that flips back ends the error, and the next flip is reported
    value = Width'($urandom());
    write(value);
    parity_reports = 0;
    for (int flip = 0; flip < 2; flip++) begin
      upset_value = value ^ Width'(4);
      force u_parity.g_parity.copy0_q = upset_value;
      #1 release u_parity.g_parity.copy0_q;
      repeat (3) next_cycle();
      upset_value = value;
      force u_parity.g_parity.copy0_q = upset_value;
      #1 release u_parity.g_parity.copy0_q;
      expect_equal("parity recovered err", 32'(parity_err), 0);
      next_cycle();
    end
    expect_equal("parity reports of two flips", parity_reports, 2);

    // A write in the cycle of the report clears it
    upset_value = value ^ Width'(1);
    force u_parity.g_parity.copy0_q = upset_value;
    #1 release u_parity.g_parity.copy0_q;
    parity_reports = 0;
    write(value);
    expect_equal("parity write over error", 32'(parity_q), 32'(value));
    expect_equal("parity write over error err", 32'(parity_err), 0);
    repeat (2) next_cycle();
    expect_equal("parity reports with write", parity_reports, 1);

    // Two flipped bits escape parity
    value = Width'($urandom());
    write(value);
    upset_value = value ^ Width'(3);
    force u_parity.g_parity.copy0_q = upset_value;
    #1 release u_parity.g_parity.copy0_q;
    expect_equal("parity double upset err", 32'(parity_err), 0);
    write(value);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    errors = 0;
    rst_n  = 3'b000;
    enable = 1'b0;
    data   = '0;
    vote_a = '0;
    vote_b = '0;
    vote_c = '0;

    test_voter();

    // Reset released between edges
    repeat (3) next_cycle();
    rst_n = 3'b111;
    next_cycle();
    expect_equal("tmr reset value", 32'(tmr_q), 32'(ResetValue));
    expect_equal("tmr reset err", 32'(tmr_err), 0);
    expect_equal("parity reset value", 32'(parity_q), 32'(ResetValue));
    expect_equal("parity reset err", 32'(parity_err), 0);

    test_tmr_register();
    test_parity_register();

    // Reset again in mid-operation
    write(8'h3C);
    rst_n = 3'b000;
    #1;
    expect_equal("tmr async reset", 32'(tmr_q), 32'(ResetValue));
    expect_equal("parity async reset", 32'(parity_q), 32'(ResetValue));
    expect_equal("parity async reset err", 32'(parity_err), 0);
    next_cycle();
    rst_n = 3'b111;
    write(8'h5A);
    expect_equal("tmr after reset", 32'(tmr_q), 32'h5A);
    expect_equal("parity after reset", 32'(parity_q), 32'h5A);

    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
