// ============================================================================
// tb_crc32.sv : Parallel CRC-32 unit test
// ============================================================================

module tb_crc32;

  localparam string Name = "tb_crc32";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 50_000;
  localparam int RandomStrings = 200;
  localparam int StepBytes[3] = '{1, 4, 16};

  typedef byte unsigned byte_queue_t[$];

  logic         clk;
  int           errors;

  logic [ 31:0] crc1_in;
  logic [  7:0] data1;
  logic [ 31:0] crc1_out;
  logic [ 31:0] crc4_in;
  logic [ 31:0] data4;
  logic [ 31:0] crc4_out;
  logic [ 31:0] crc16_in;
  logic [127:0] data16;
  logic [ 31:0] crc16_out;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  pag_crc32_step #(
      .BYTES(1)
  ) u_crc1 (
      .crc_i (crc1_in),
      .data_i(data1),
      .crc_o (crc1_out)
  );

  pag_crc32_step #(
      .BYTES(4)
  ) u_crc4 (
      .crc_i (crc4_in),
      .data_i(data4),
      .crc_o (crc4_out)
  );

  pag_crc32_step #(
      .BYTES(16)
  ) u_crc16 (
      .crc_i (crc16_in),
      .data_i(data16),
      .crc_o (crc16_out)
  );

  // Reference: one byte at a time, one bit at a time, as zlib defines it
  function automatic logic [31:0] reference_crc(input byte_queue_t bytes);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[index]) begin
      crc ^= 32'(bytes[index]);
      repeat (8) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Run a string through one DUT width, one step per clock
  task automatic dut_crc(input int width, input byte_queue_t bytes, output logic [31:0] result);
    logic [31:0] running;
    running = 32'hFFFF_FFFF;
    for (int offset = 0; offset < bytes.size(); offset += width) begin
      for (int lane = 0; lane < width; lane++) begin
        case (width)
          1:       data1 = bytes[offset+lane];
          4:       data4[8*lane+:8] = bytes[offset+lane];
          default: data16[8*lane+:8] = bytes[offset+lane];
        endcase
      end
      crc1_in  = running;
      crc4_in  = running;
      crc16_in = running;
      @(posedge clk);
      case (width)
        1:       running = crc1_out;
        4:       running = crc4_out;
        default: running = crc16_out;
      endcase
    end
    result = ~running;
  endtask

  function automatic byte_queue_t text_bytes(input string text);
    byte_queue_t bytes;
    for (int index = 0; index < text.len(); index++) begin
      bytes.push_back(byte'(text[index]));
    end
    return bytes;
  endfunction

  task automatic check_known(input string what, input byte_queue_t bytes,
                             input logic [31:0] expected);
    logic [31:0] result;
    if (reference_crc(bytes) !== expected) begin
      errors++;
      $error("%s: reference gives %h, expected %h", what, reference_crc(bytes), expected);
    end
    foreach (StepBytes[index]) begin
      if (bytes.size() % StepBytes[index] == 0) begin
        dut_crc(StepBytes[index], bytes, result);
        if (result !== expected) begin
          errors++;
          $error("%s with %0d bytes a step: %h, expected %h", what, StepBytes[index], result,
                 expected);
        end
      end
    end
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    byte_queue_t bytes;
    logic [31:0] result;
    logic [31:0] expected;

    errors = 0;
    data1  = '0;
    data4  = '0;
    data16 = '0;

    // Known values, from zlib.crc32
    check_known("check string", text_bytes("123456789"), 32'hCBF4_3926);
    check_known("32-byte text", text_bytes("0123456789abcdefFEDCBA9876543210"), 32'h842E_E68C);
    check_known("48-byte text", text_bytes("The quick brown fox jumps over the lazy dog!!!!!"),
                32'hBA3F_C83D);
    bytes.delete();
    for (int value = 0; value < 64; value++) bytes.push_back(byte'(value));
    check_known("bytes 0 to 63", bytes, 32'h100E_CE8C);
    bytes.delete();
    repeat (16) bytes.push_back(8'hFF);
    check_known("16 bytes of FF", bytes, 32'h3FB3_C61A);

    // Random strings against the reference at every width
    for (int trial = 0; trial < RandomStrings; trial++) begin
      bytes.delete();
      repeat (16 * $urandom_range(1, 16)) bytes.push_back(byte'($urandom()));
      expected = reference_crc(bytes);
      foreach (StepBytes[index]) begin
        if (StepBytes[index] != 1 || trial < 20) begin
          dut_crc(StepBytes[index], bytes, result);
          if (result !== expected) begin
            errors++;
            $error("random string %0d with %0d bytes a step: %h, expected %h", trial,
                   StepBytes[index], result, expected);
          end
        end
      end
    end

    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
