// ============================================================================
// tb_secded.sv : SECDED encoder and decoder unit test
// ============================================================================

// The harnesses belong to this test alone, so they share its file
/* verilator lint_off DECLFILENAME */
module secded_harness #(
    parameter int DATA_W         = 80,
    parameter int EXPECT_CHECK_W = 8,
    parameter int WORDS          = 48,
    parameter int PAIRS          = 32
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o
);

  localparam int CheckWidth = pag_secded_pkg::check_width(DATA_W);
  localparam int CodeWidth = DATA_W + CheckWidth;

  logic [    DATA_W-1:0] data;
  logic [CheckWidth-1:0] check;
  logic [    DATA_W-1:0] dec_data_in;
  logic [CheckWidth-1:0] dec_check_in;
  logic [    DATA_W-1:0] dec_data_out;
  logic                  dec_sec;
  logic                  dec_ded;

  int                    columns      [DATA_W];

  pag_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data),
      .check_o(check)
  );

  pag_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_i (dec_data_in),
      .check_i(dec_check_in),
      .data_o (dec_data_out),
      .sec_o  (dec_sec),
      .ded_o  (dec_ded)
  );

  // Reference columns, sorted by weight and then by value
  function automatic void build_columns();
    int count;
    count = 0;
    for (int weight = 3; weight <= CheckWidth; weight += 2) begin
      for (int value = 0; value < (1 << CheckWidth); value++) begin
        if ($countones(value) == weight && count < DATA_W) begin
          columns[count] = value;
          count++;
        end
      end
    end
    if (count != DATA_W) begin
      $error("reference found %0d columns for %0d data bits", count, DATA_W);
    end
  endfunction

  function automatic logic [CheckWidth-1:0] reference_check(input logic [DATA_W-1:0] value);
    logic [CheckWidth-1:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (value[bit_index]) begin
        result ^= CheckWidth'(columns[bit_index]);
      end
    end
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] value;
    value = '0;
    for (int chunk = 0; chunk < DATA_W; chunk += 32) begin
      value = DATA_W'({value, $urandom()});
    end
    return value;
  endfunction

  task automatic fail(input string message);
    errors_o++;
    $error("DATA_W=%0d: %s", DATA_W, message);
  endtask

  // Apply a code word, then wait one clock for the decoder outputs
  task automatic apply(input logic [CodeWidth-1:0] code);
    {dec_check_in, dec_data_in} = code;
    @(posedge clk);
  endtask

  task automatic check_word(input logic [DATA_W-1:0] value, input bit all_pairs);
    logic [CodeWidth-1:0] clean;
    logic [CodeWidth-1:0] bad;
    int                   first;
    int                   second;

    data = value;
    @(posedge clk);
    if (check !== reference_check(value)) begin
      fail($sformatf("check %h, expected %h for %h", check, reference_check(value), value));
    end
    clean = {reference_check(value), value};

    // Clean word
    apply(clean);
    if (dec_data_out !== value || dec_sec !== 1'b0 || dec_ded !== 1'b0) begin
      fail($sformatf(
           "clean word %h gave data %h sec %b ded %b", value, dec_data_out, dec_sec, dec_ded));
    end

    // Every single-bit error
    for (int position = 0; position < CodeWidth; position++) begin
      bad = clean;
      bad[position] = !bad[position];
      apply(bad);
      if (dec_data_out !== value || dec_sec !== 1'b1 || dec_ded !== 1'b0) begin
        fail($sformatf(
             "single error at %0d: data %h sec %b ded %b", position, dec_data_out, dec_sec, dec_ded
             ));
      end
    end

    // Double-bit errors, all pairs or a random sample
    if (all_pairs) begin
      for (int low = 0; low < CodeWidth; low++) begin
        for (int high = low + 1; high < CodeWidth; high++) begin
          bad = clean;
          bad[low] = !bad[low];
          bad[high] = !bad[high];
          apply(bad);
          if (dec_data_out !== bad[DATA_W-1:0] || dec_sec !== 1'b0 || dec_ded !== 1'b1) begin
            fail($sformatf("double error at %0d,%0d: sec %b ded %b", low, high, dec_sec, dec_ded));
          end
        end
      end
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        first  = $urandom_range(CodeWidth - 1);
        second = $urandom_range(CodeWidth - 2);
        if (second >= first) begin
          second++;
        end
        bad = clean;
        bad[first] = !bad[first];
        bad[second] = !bad[second];
        apply(bad);
        if (dec_data_out !== bad[DATA_W-1:0] || dec_sec !== 1'b0 || dec_ded !== 1'b1) begin
          fail($sformatf("double error at %0d,%0d: sec %b ded %b", first, second, dec_sec, dec_ded
               ));
        end
      end
    end
  endtask

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    build_columns();

    if (CheckWidth != EXPECT_CHECK_W || $bits(check) != EXPECT_CHECK_W) begin
      fail($sformatf("check width %0d, expected %0d", $bits(check), EXPECT_CHECK_W));
    end

    check_word('0, 1'b1);
    check_word('1, 1'b0);
    check_word(random_word(), 1'b1);
    for (int word = 0; word < WORDS; word++) begin
      check_word(random_word(), 1'b0);
    end

    done_o = 1'b1;
  end

endmodule

module tb_secded;

  localparam string Name = "tb_secded";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 100_000;

  logic clk;
  logic [2:0] done;
  int errors[3];

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  secded_harness #(
      .DATA_W        (80),
      .EXPECT_CHECK_W(8)
  ) u_width80 (
      .clk     (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  secded_harness #(
      .DATA_W        (32),
      .EXPECT_CHECK_W(7)
  ) u_width32 (
      .clk     (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  secded_harness #(
      .DATA_W        (64),
      .EXPECT_CHECK_W(8)
  ) u_width64 (
      .clk     (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    wait (&done);
    if (errors[0] + errors[1] + errors[2] != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors[0] + errors[1] + errors[2]);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
