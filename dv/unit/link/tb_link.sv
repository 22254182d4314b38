// ============================================================================
// tb_link.sv : output link unit test
// ============================================================================

bind pag_link pag_link_assert u_assert (.*);

module tb_link;

  timeunit 1ns; timeprecision 1ps;

  import pag_pkg::*;

  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_link";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 600_000;
  localparam int BankCount = 4;
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;

  typedef struct {
    logic [31:0] data;
    logic        hdr;
    longint      cycle;
  } written_t;

  // ==========================================================================
  // DUT and reset
  // ==========================================================================
  logic                   clk;
  logic                   rst_n_ext;
  logic                   rst_sync_n;
  logic      [       2:0] rst_tmr_n;
  logic      [WORD_W-1:0] m_axis_tdata;
  logic                   m_axis_tlast;
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  ob_wr_t                 bcode_link_wr;
  logic      [ OCC_W-1:0] link_bcode_space;
  logic      [ OCC_W-1:0] link_core_occupancy;
  misc_cfg_t              misc_cfg;
  link_evt_t              link_mon_evt;
  log_req_t               link_mon_log;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  pag_rst_sync #(
      .RAD_HARD(RAD_HARD)
  ) u_rst_sync (
      .clk         (clk),
      .rst_n_i     (rst_n_ext),
      .rst_copy_n_o(rst_tmr_n),
      .rst_n_o     (rst_sync_n)
  );

  pag_link #(
      .RAD_HARD(RAD_HARD)
  ) u_link (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .rst_tmr_n           (rst_tmr_n),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .bcode_link_wr       (bcode_link_wr),
      .link_bcode_space    (link_bcode_space),
      .link_core_occupancy (link_core_occupancy),
      .wstore_link_misc_cfg(misc_cfg),
      .link_mon_evt        (link_mon_evt),
      .link_mon_log        (link_mon_log)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  int              errors;
  longint          cycle;

  // stimulus controls
  bit              writer_on;
  int              write_percent;
  int              burst_max;
  int              hdr_percent;
  int              directed_counts                                        [$];
  bit              directed_hdr                                           [$];
  int              ready_mode;  // 0 low, 1 high, 2 random with long holds
  int              ready_percent;
  int              hold_left;
  bit              hold_level;

  // scoreboard
  written_t        expected                                               [$];
  longint          consumed;  // words taken by packets since reset
  longint          written_total;
  logic     [31:0] data_mask                                              [longint];
  bit              uncorrectable                                          [longint];
  logic     [31:0] packet                                                 [$];
  bit              in_packet;
  logic     [15:0] expected_seq;
  int              packets_seen;
  int              partial_seen;
  int              idle_seen;
  int              stall_seen;
  int              stall_seen_before;
  int              bad_crc_seen;
  int              evt_packets;
  int              evt_idle;
  int              evt_stall;
  int              evt_corrected;
  int              evt_uncorrectable;
  log_req_t        logs                                                   [$];
  longint          last_packet_start;

  // ==========================================================================
  // Reference CRC, one bit at a time
  // ==========================================================================
  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [31:0] word);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      crc ^= 32'(word[8*byte_index+:8]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ CrcPoly) : (crc >> 1);
    end
    return crc;
  endfunction

  // ==========================================================================
  // Drivers, on the falling edge
  // ==========================================================================
  always @(negedge clk) begin
    ob_wr_t wr;
    int     count;
    wr    = '0;
    count = 0;
    if (rst_sync_n && rst_n_ext) begin
      if (directed_counts.size() != 0) begin
        if (directed_counts[0] <= int'(link_bcode_space)) begin
          count = directed_counts.pop_front();
        end
      end else if (writer_on && ($urandom_range(99) < write_percent)) begin
        count = $urandom_range(burst_max, 1);
        if (count > int'(link_bcode_space)) count = int'(link_bcode_space);
      end
      for (int port = 0; port < count; port++) begin
        wr.word[port] = $urandom();
        if (directed_hdr.size() != 0) begin
          wr.hdr_start[port] = directed_hdr.pop_front();
        end else begin
          wr.hdr_start[port] = ($urandom_range(99) < hdr_percent);
        end
        expected.push_back('{data: wr.word[port], hdr: wr.hdr_start[port], cycle: cycle + 1});
      end
      wr.count = 3'(count);
      written_total += count;
    end
    bcode_link_wr <= wr;

    // backpressure
    case (ready_mode)
      0: m_axis_tready <= 1'b0;
      1: m_axis_tready <= 1'b1;
      default: begin
        if (hold_left > 0) begin
          hold_left--;
          m_axis_tready <= hold_level;
        end else if ($urandom_range(999) < 3) begin
          hold_left  = $urandom_range(2000, 50);
          hold_level = $urandom_range(1);
          m_axis_tready <= hold_level;
        end else begin
          m_axis_tready <= ($urandom_range(99) < ready_percent);
        end
      end
    endcase
  end

  // ==========================================================================
  // Packet checks
  // ==========================================================================
  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  task automatic check_packet();
    logic   [31:0] crc;
    logic   [31:0] expected_word;
    logic   [15:0] length;
    logic   [15:0] offset;
    logic   [15:0] expected_offset;
    bit            bad;
    longint        index;

    if (packet[0][15:0] !== expected_seq) begin
      fail($sformatf("sequence %0d, expected %0d", packet[0][15:0], expected_seq));
    end
    expected_seq++;

    length = packet[1][15:0];
    offset = packet[1][31:16];
    if (length == 0 || length > 16'(PAYLOAD_WORDS)) begin
      fail($sformatf("payload length %0d", length));
      return;
    end
    if (expected.size() < int'(length)) begin
      fail($sformatf("packet of %0d words with %0d written", length, expected.size()));
      return;
    end

    // payload against the words written, in order
    bad             = 1'b0;
    expected_offset = 16'hFFFF;
    for (int position = 0; position < int'(length); position++) begin
      index         = consumed + position;
      expected_word = expected[position].data;
      if (data_mask.exists(index)) begin
        if (uncorrectable.exists(index)) begin
          bad = 1'b1;
          expected_word ^= data_mask[index];
        end
      end
      if (packet[2+position] !== expected_word) begin
        fail($sformatf(
             "packet %0d payload %0d: %h, expected %h",
             expected_seq - 1,
             position,
             packet[2+position],
             expected_word
             ));
      end
      if (expected[position].hdr && expected_offset == 16'hFFFF) begin
        expected_offset = 16'(position);
      end
    end
    for (int position = int'(length); position < PAYLOAD_WORDS; position++) begin
      if (packet[2+position] !== '0) begin
        fail($sformatf("padding word %0d is %h", position, packet[2+position]));
      end
    end
    if (offset !== expected_offset) begin
      fail($sformatf("first header offset %h, expected %h", offset, expected_offset));
    end

    // CRC over words 0 to 254
    crc = 32'hFFFF_FFFF;
    for (int word = 0; word < PACKET_WORDS - 1; word++) crc = crc_word(crc, packet[word]);
    crc = ~crc;
    if (bad) begin
      bad_crc_seen++;
      if (packet[255] !== ~crc) fail($sformatf("CRC %h, expected inverted %h", packet[255], ~crc));
    end else if (packet[255] !== crc) begin
      fail($sformatf("CRC %h, expected %h", packet[255], crc));
    end

    // A partial packet needs FLUSH_TIMEOUT quiet cycles after its last word
    if (length < 16'(PAYLOAD_WORDS)) begin
      partial_seen++;
      if (misc_cfg.flush_timeout == '0) begin
        fail("partial packet with the flush timeout disabled");
      end else if (expected.size() > int'(length)) begin
        if (expected[length].cycle - expected[length-1].cycle - 1 < longint'(misc_cfg.flush_timeout)) begin
          fail($sformatf(
               "partial packet after %0d quiet cycles",
               expected[length].cycle - expected[length-1].cycle - 1
               ));
        end
      end
    end

    repeat (int'(length)) void'(expected.pop_front());
    consumed += length;
    packets_seen++;
  endtask

  // ==========================================================================
  // Monitor, on the rising edge
  // ==========================================================================
  always @(posedge clk) begin
    cycle++;
    stall_seen_before = stall_seen;
    // the state is unknown until the first edge in reset
    if (m_axis_tvalid && !rst_sync_n && cycle > 1) fail("tvalid high in reset");
    if (m_axis_tvalid && !m_axis_tready) stall_seen++;
    if (m_axis_tvalid && m_axis_tready) begin
      if (!in_packet) begin
        if (m_axis_tdata[31:16] == PACKET_SYNC) begin
          in_packet = 1'b1;
          last_packet_start = cycle;
          packet.delete();
          packet.push_back(m_axis_tdata);
          if (m_axis_tlast) fail("tlast on a sync word");
        end else begin
          idle_seen++;
          if (m_axis_tdata !== IDLE_WORD || m_axis_tlast !== 1'b0) begin
            fail($sformatf("word %h last %b outside a packet", m_axis_tdata, m_axis_tlast));
          end
        end
      end else begin
        packet.push_back(m_axis_tdata);
        if (m_axis_tlast !== (packet.size() == PACKET_WORDS)) begin
          fail($sformatf("tlast %b on packet word %0d", m_axis_tlast, packet.size() - 1));
        end
        if (packet.size() == PACKET_WORDS) begin
          check_packet();
          in_packet = 1'b0;
        end
      end
    end
    if (rst_sync_n) begin
      evt_packets += int'(link_mon_evt.packet);
      evt_idle += int'(link_mon_evt.idle_word);
      evt_stall += int'(link_mon_evt.out_stall);
      evt_corrected += int'(link_mon_evt.ob_corrected);
      evt_uncorrectable += int'(link_mon_evt.ob_uncorrectable);
      if (link_mon_evt.tmr_error) fail("tmr_error without an upset");
      if (link_mon_log.valid) logs.push_back(link_mon_log);
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic clear_scoreboard();
    expected.delete();
    data_mask.delete();
    uncorrectable.delete();
    packet.delete();
    logs.delete();
    in_packet         = 1'b0;
    consumed          = 0;
    expected_seq      = '0;
    packets_seen      = 0;
    partial_seen      = 0;
    idle_seen         = 0;
    stall_seen        = 0;
    bad_crc_seen      = 0;
    evt_packets       = 0;
    evt_idle          = 0;
    evt_stall         = 0;
    evt_corrected     = 0;
    evt_uncorrectable = 0;
  endtask

  // Reset and check that the port opens after edge 3
  task automatic apply_reset(input int low_cycles);
    @(posedge clk);
    #1ns;
    rst_n_ext = 1'b0;
    repeat (low_cycles) @(posedge clk);
    clear_scoreboard();
    @(negedge clk);
    rst_n_ext = 1'b1;
    for (int edge_number = 1; edge_number <= 3; edge_number++) begin
      @(posedge clk);
      #1ns;
      if (m_axis_tvalid !== (edge_number == 3)) begin
        fail($sformatf("tvalid %b after edge %0d", m_axis_tvalid, edge_number));
      end
    end
    if (m_axis_tdata !== IDLE_WORD || m_axis_tlast !== 1'b0) fail("first word is not idle");
    if (link_bcode_space !== OCC_W'(OB_DEPTH) || link_core_occupancy !== '0) begin
      fail("buffer not empty after reset");
    end
  endtask

  // Wait until every word written has left in a packet
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((expected.size() != 0 || in_packet || directed_counts.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("%0d words still unsent after %0d cycles", expected.size(), limit));
    end
  endtask

  // Event counts against the words seen, with the port stalled so that no
  // transfer is still on its way into the registered events
  task automatic check_events(input string phase);
    int saved_mode;
    saved_mode = ready_mode;
    ready_mode = 0;
    repeat (4) @(posedge clk);
    #1ns;
    if (evt_packets != packets_seen) begin
      fail($sformatf("%s: %0d packet events, %0d packets", phase, evt_packets, packets_seen));
    end
    if (evt_idle != idle_seen) begin
      fail($sformatf("%s: %0d idle events, %0d idle words", phase, evt_idle, idle_seen));
    end
    if (evt_stall != stall_seen_before) begin
      fail($sformatf("%s: %0d stall events, %0d stall cycles", phase, evt_stall, stall_seen_before
           ));
    end
    ready_mode = saved_mode;
  endtask

  // Flip data bits of the buffer word that holds global word index
  task automatic corrupt(input longint index, input logic [31:0] mask, input bit is_uncorrectable);
    int address;
    int bank;
    int row;
    address = int'(index % OB_DEPTH);
    bank    = address % BankCount;
    row     = address / BankCount;
    case (bank)
      0: u_link.g_bank[0].u_ram.mem[row][31:0] ^= mask;
      1: u_link.g_bank[1].u_ram.mem[row][31:0] ^= mask;
      2: u_link.g_bank[2].u_ram.mem[row][31:0] ^= mask;
      default: u_link.g_bank[3].u_ram.mem[row][31:0] ^= mask;
    endcase
    data_mask[index] = mask;
    if (is_uncorrectable) uncorrectable[index] = 1'b1;
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    longint base;
    int     idle_before;
    int     packets_before;
    int     partial_before;

    errors                 = 0;
    cycle                  = 0;
    rst_n_ext              = 1'b0;
    writer_on              = 1'b0;
    write_percent          = 0;
    burst_max              = 4;
    hdr_percent            = 5;
    ready_mode             = 1;
    ready_percent          = 70;
    hold_left              = 0;
    hold_level             = 1'b1;
    written_total          = 0;
    bcode_link_wr          = '0;
    m_axis_tready          = 1'b0;
    misc_cfg               = '0;
    misc_cfg.flush_timeout = 16'd50;
    clear_scoreboard();

    // ------------------------------------------------------------------------
    // Reset, port opening and idle fill
    // ------------------------------------------------------------------------
    apply_reset(5);
    repeat (100) @(posedge clk);
    if (idle_seen < 95) fail($sformatf("only %0d idle words after reset", idle_seen));

    // ------------------------------------------------------------------------
    // Flush of one small write
    // ------------------------------------------------------------------------
    directed_counts.push_back(3);
    directed_hdr = '{1'b0, 1'b1, 1'b0};
    base = cycle;
    while (packets_seen == 0 && cycle < base + 500) @(posedge clk);
    if (packets_seen != 1 || partial_seen != 1) begin
      fail("single small write was not flushed");
    end else if (last_packet_start - base > longint'(misc_cfg.flush_timeout) + 12) begin
      fail($sformatf("flush packet started %0d cycles after the write", last_packet_start - base));
    end
    check_events("flush");

    // ------------------------------------------------------------------------
    // Flush disabled: a packet leaves only when full
    // ------------------------------------------------------------------------
    misc_cfg.flush_timeout = '0;
    repeat (5) directed_counts.push_back(1);
    repeat (3000) @(posedge clk);
    if (packets_seen != 1) fail("packet sent with the flush timeout disabled");
    repeat (62) directed_counts.push_back(4);
    drain(1000);
    if (packets_seen != 2 || partial_seen != 1) fail("full packet not sent");

    // ------------------------------------------------------------------------
    // Throughput: packets back to back while the buffer is full
    // ------------------------------------------------------------------------
    misc_cfg.flush_timeout = 16'd64;
    writer_on              = 1'b1;
    write_percent          = 100;
    burst_max              = 4;
    while (link_core_occupancy < 12'd1500) @(posedge clk);
    wait (!in_packet);
    @(posedge clk);
    wait (in_packet);
    idle_before    = idle_seen;
    packets_before = packets_seen;
    while (packets_seen < packets_before + 20) @(posedge clk);
    if (idle_seen != idle_before) begin
      fail($sformatf("%0d idle words between full packets", idle_seen - idle_before));
    end
    writer_on = 1'b0;
    drain(20_000);
    check_events("throughput");

    // ------------------------------------------------------------------------
    // Random traffic, random backpressure with long holds
    // ------------------------------------------------------------------------
    for (int round = 0; round < 12; round++) begin
      misc_cfg.flush_timeout = 16'($urandom_range(200, 8));
      writer_on              = 1'b1;
      write_percent          = $urandom_range(60, 1);
      burst_max              = $urandom_range(4, 1);
      hdr_percent            = $urandom_range(30, 0);
      ready_mode             = 2;
      ready_percent          = $urandom_range(100, 30);
      partial_before         = partial_seen;
      for (int burst = 0; burst < 6; burst++) begin
        writer_on = 1'b1;
        repeat ($urandom_range(1500, 10)) @(posedge clk);
        writer_on = 1'b0;
        repeat ($urandom_range(400, 1)) @(posedge clk);
      end
      hold_left  = 0;
      ready_mode = 1;
      drain(40_000);
      check_events($sformatf("random round %0d", round));
    end
    if (partial_seen == 0) fail("no partial packet in the random rounds");

    // ------------------------------------------------------------------------
    // Output-buffer errors
    // ------------------------------------------------------------------------
    misc_cfg.flush_timeout = 16'd40;
    ready_mode = 0;
    hdr_percent = 10;
    repeat (4) @(posedge clk);
    base = consumed;
    repeat (150) directed_counts.push_back(4);
    wait (directed_counts.size() == 0);
    repeat (4) @(posedge clk);
    #1ns;
    if (RAD_HARD) begin
      corrupt(base + 100, 32'h0001_0100, 1'b1);
      corrupt(base + 253 + 47, 32'h0000_0200, 1'b0);
    end else begin
      corrupt(base + 100, 32'h0000_0100, 1'b1);
    end
    ready_mode = 1;
    drain(5000);
    if (bad_crc_seen != 1) fail($sformatf("%0d packets with an inverted CRC", bad_crc_seen));
    if (evt_uncorrectable != 1) fail($sformatf("%0d uncorrectable events", evt_uncorrectable));
    if (evt_corrected != int'(RAD_HARD)) fail($sformatf("%0d corrected events", evt_corrected));
    if (logs.size() != 1) begin
      fail($sformatf("%0d log entries", logs.size()));
    end else if (logs[0].code !== LOG_OB_UNCORR ||
                 logs[0].detail !== 24'((base + 100) % OB_DEPTH)) begin
      fail($sformatf("log code %h detail %h", logs[0].code, logs[0].detail));
    end
    check_events("buffer errors");

    // ------------------------------------------------------------------------
    // Reset under traffic
    // ------------------------------------------------------------------------
    misc_cfg.flush_timeout = 16'd30;
    writer_on              = 1'b1;
    write_percent          = 40;
    burst_max              = 4;
    ready_mode             = 2;
    ready_percent          = 80;
    repeat (3000) @(posedge clk);
    writer_on = 1'b0;
    apply_reset(3);
    writer_on = 1'b1;
    repeat (3000) @(posedge clk);
    writer_on  = 1'b0;
    hold_left  = 0;
    ready_mode = 1;
    drain(40_000);
    if (packets_seen == 0) fail("no packet after the reset under traffic");
    check_events("after reset");

    $display("%s: %0d words written, %0d packets since the last reset", Name, written_total,
             packets_seen);
    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
