// ============================================================================
// tb_top.sv : Pagosa-AE top-level testbench
// ============================================================================

// Helpers that the tests call many times are kept as functions of their own
// (no_inline_task), because the simulator copied them into every call site
// and the copies made most of the C++ of each top-level image. They touch
// testbench state only, so the warning that their outside references are not
// ordered is waived. Tasks that drive the ports, reset, forces or memories of
// the DUT stay inlined.
/* verilator lint_off IMPURE */

module tb_top
  import tb_pkg::*;
  import pag_model_dpi::*;
#(
    parameter bit LATENT   = 1'b1,
    parameter bit RAD_HARD = 1'b1
) ();

  timeunit 1ps;
  timeprecision 1ps;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================
  logic         clk   = 1'b0;
  logic         rst_n = 1'b1;

  always begin
    #CLK_LOW_PS clk = 1'b1;
    #CLK_HIGH_PS clk = 1'b0;
  end

  logic [127:0] s_axis_tdata;
  logic [  1:0] s_axis_tuser;
  logic         s_axis_tlast;
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [ 31:0] m_axis_tdata;
  logic         m_axis_tlast;
  logic         m_axis_tvalid;
  logic         m_axis_tready;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 12:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  // The netlist is synthesized for one set of parameters and takes none.
  pag_top
`ifndef PAG_NETLIST
  #(
      .LATENT  (LATENT),
      .RAD_HARD(RAD_HARD)
  )
`endif
  u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  tb_source u_source (
      .clk          (clk),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready)
  );

  tb_sink u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

  tb_apb u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ==========================================================================
  // Test state and checks
  // ==========================================================================
  string  test_name   = "";
  string  base_name   = "";     // test_name without the build suffix
  int     seed        = 1;
  int     failures    = 0;
  bit     finished    = 1'b0;
  longint cycle       = 0;
  longint max_cycles  = 1_000_000;
  int     next_number = 0;      // frame number of the next header
  int     flush_cycles = 64;

  always @(posedge clk) cycle <= cycle + 1;

  // A Verilator run ends at the first $error, so there each failure is
  // printed as an error line and the summary still follows.
  function automatic void fail(input string text);
    /* verilator no_inline_task */
    failures++;
`ifdef VERILATOR
    $display("%%Error: %s: %s", test_name, text);
`else
    $error("%s: %s", test_name, text);
`endif
  endfunction

  function automatic void check(input bit condition, input string text);
    /* verilator no_inline_task */
    if (!condition) fail(text);
  endfunction

  // Words in the output buffer. The netlist keeps no internal names, so there
  // it reads 0 and the sink's packet state alone shows a drained link.
  function automatic int link_occupancy();
`ifdef PAG_NETLIST
    return 0;
`else
    return int'(u_dut.link_core_occupancy);
`endif
  endfunction

  function automatic void check_value(input string what, input longint actual, input longint expected);
    /* verilator no_inline_task */
    if (actual != expected) fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
  endfunction

  function automatic longint model_stat(input int which);
    /* verilator no_inline_task */
    longint value;
    if (pm_stat(which, value) != 0) begin
      fail($sformatf("model statistic %0d is not available", which));
      return -1;
    end
    return value;
  endfunction

  // Test code resumes one time unit after an edge, where it may drive
  task automatic wait_cycles(input int cycles);
    /* verilator no_inline_task */
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic next_cycle();
    wait_cycles(1);
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_write(input addr_t addr, input bit [31:0] data,
                           input bit expect_err = 1'b0, input bit [3:0] strb = 4'hF);
    /* verilator no_inline_task */
    bit err;
    u_apb.write(addr, data, err, strb);
    if (u_apb.wait_states != 0) fail($sformatf("write %04h took %0d wait states", addr, u_apb.wait_states));
    if (err != expect_err)
      fail($sformatf("write %04h = %08h strobes %04b: pslverr %0b, expected %0b",
                     addr, data, strb, err, expect_err));
  endtask

  task automatic reg_read(input addr_t addr, output bit [31:0] data, input bit expect_err = 1'b0);
    /* verilator no_inline_task */
    bit err;
    u_apb.read(addr, data, err);
    if (u_apb.wait_states != 0) fail($sformatf("read %04h took %0d wait states", addr, u_apb.wait_states));
    if (err != expect_err) fail($sformatf("read %04h: pslverr %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic reg_check(input addr_t addr, input bit [31:0] expected, input string name,
                           input bit [31:0] mask = 32'hFFFF_FFFF);
    /* verilator no_inline_task */
    bit [31:0] value;
    reg_read(addr, value);
    if ((value & mask) != (expected & mask))
      fail($sformatf("%s (%04h) reads %08h, expected %08h under mask %08h", name, addr, value, expected, mask));
  endtask

  task automatic read_counter(input int n, output longint value);
    /* verilator no_inline_task */
    bit [31:0] data;
    reg_read(A_COUNTER + addr_t'(4 * n), data);
    value = longint'(data);
  endtask

  task automatic counter_check(input int n, input longint expected);
    /* verilator no_inline_task */
    longint value;
    read_counter(n, value);
    check_value(COUNTER_NAMES[n], value, expected);
  endtask

  // Every counter of errors and upsets, except those in the mask, reads 0.
  // Rate control under random backpressure is normal operation, so degraded
  // slices are compared with the stream instead.
  task automatic error_counters_zero(input bit [31:0] except = 32'h0);
    /* verilator no_inline_task */
    int errors[$] = '{C_ROW_CRC_ERRORS, C_ROW_LENGTH_ERRORS, C_ROW_INDEX_ERRORS, C_MISSING_ROWS,
                      C_FRAME_GAPS, C_TRUNCATED_FRAMES, C_TRAILER_MISMATCHES, C_DROPPED_BEATS,
                      C_SATURATED_PIXELS, C_MISSING_SLICES, C_SUBSTITUTED_BLOCKS,
                      C_LB_CORRECTED, C_LB_UNCORRECTABLE, C_REF_CORRECTED, C_REF_UNCORRECTABLE,
                      C_OB_CORRECTED, C_OB_UNCORRECTABLE, C_TMR_CORRECTIONS, C_RESTARTS,
                      C_WATCHDOG_EXPIRIES, C_SLICE_PARITY};
    foreach (errors[i]) begin
      if (except[errors[i]]) continue;
      counter_check(errors[i], 0);
    end
    counter_check(C_DEGRADED_SLICES, model_stat(PM_STAT_DEGRADED));
  endtask

  task automatic log_check(input int entry, input int code, input int detail, input int frame_number,
                           input bit [23:0] detail_mask = 24'hFF_FFFF);
    /* verilator no_inline_task */
    bit [31:0] word0;
    bit [31:0] word1;
    reg_read(A_LOG + addr_t'(8 * entry), word0);
    reg_read(A_LOG + addr_t'(8 * entry + 4), word1);
    if (word0[31:24] != 8'(code) || (word0[23:0] & detail_mask) != (24'(detail) & detail_mask))
      fail($sformatf("log entry %0d is %08h, expected code %02h detail %06h (mask %06h)",
                     entry, word0, code, detail, detail_mask));
    if (word1 != 32'(frame_number))
      fail($sformatf("log entry %0d frame number %0d, expected %0d", entry, word1, frame_number));
  endtask

  task automatic log_count_check(input int entries, input bit overflow = 1'b0);
    /* verilator no_inline_task */
    reg_check(A_LOG_STATUS, (32'(overflow) << 8) | 32'(entries), "LOG_STATUS");
  endtask

  // IRQ_STATUS.DEGRADED follows the stream unless the test expects it
  task automatic irq_status_check(input bit [7:0] expected);
    /* verilator no_inline_task */
    bit [7:0] value;
    value = expected;
    if (model_stat(PM_STAT_DEGRADED) > 0) value[IRQ_DEGRADED] = 1'b1;
    reg_check(A_IRQ_STATUS, 32'(value), "IRQ_STATUS");
  endtask

  // ==========================================================================
  // Input and register monitor
  // ==========================================================================
  // Every call into the model's input side is made from this one process, so
  // a beat accepted in the cycle of a restart write reaches it first.
  bit     frame_open        = 1'b0;
  int     idle_run          = 0;
  int     idle_timeout_cfg  = 32'h4000;
  longint headers_accepted  = 0;
  longint input_beats       = 0;
  longint in_stall_total    = 0;
  longint out_stall_total   = 0;
  longint idle_words_total  = 0;
  longint timeouts_seen     = 0;
  longint restarts_written  = 0;
  longint restart_beats     = 0;   // input beats up to the last restart write
  longint header_beats[$];         // input beats before each header
  longint restart_cycle     = 0;
  longint first_beat_after_restart = -1;
  bit     link_in_packet    = 1'b0;
  int     link_index        = 0;

  // Shadow ROI and swap request, so that the model knows the ROI of each
  // header it is given
  bit [31:0] roi_shadow     = 32'h0100_0100;
  bit        swap_pending   = 1'b0;

  // The frame that a restart cut open, until the restart is seen complete
  bit        restart_cut    = 1'b0;

  // measurement window
  bit     measuring         = 1'b0;
  bit     measure_header    = 1'b0;
  longint measure_in_stall  = 0;
  int     peak_occupancy    = 0;

  // Counts of the cycle-rate events before each of the last edges, newest
  // first, and their copies at the edge of the last APB transfer. A counter
  // may take the event a cycle or two after it, so reads are checked against
  // every lag up to LAG_MAX.
  localparam int LAG_MAX = 2;
  localparam int EV_IDLE  = 0;
  localparam int EV_IN    = 1;
  localparam int EV_OUT   = 2;

  longint event_history[3][LAG_MAX+1];
  longint snap_history[3][LAG_MAX+1];
  longint snap_after[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open       = 1'b0;
      idle_run         = 0;
      idle_timeout_cfg = 32'h4000;
      link_in_packet   = 1'b0;
      link_index       = 0;
      roi_shadow       = 32'h0100_0100;
      swap_pending     = 1'b0;
      restart_cut      = 1'b0;
    end else begin
      bit apb_done;
      bit swap_taken;
      apb_done   = (psel === 1'b1) && (penable === 1'b1) && (pready === 1'b1);
      swap_taken = 1'b0;
      for (int lag = LAG_MAX; lag > 0; lag--) begin
        for (int e = 0; e < 3; e++) event_history[e][lag] = event_history[e][lag-1];
      end
      event_history[EV_IDLE][0] = idle_words_total;
      event_history[EV_IN][0]   = in_stall_total;
      event_history[EV_OUT][0]  = out_stall_total;
      if (apb_done) snap_history = event_history;

      // accepted input beat
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
        if (s_axis_tuser == 2'd1 && swap_pending) begin
          pm_in_roi(int'(roi_shadow[8:0]), int'(roi_shadow[24:16]));
          swap_pending = 1'b0;
          swap_taken   = 1'b1;
        end
        pm_in_beat(int'(s_axis_tuser), s_axis_tdata);
        input_beats++;
        if (restarts_written > 0 && first_beat_after_restart < 0 && cycle > restart_cycle)
          first_beat_after_restart = cycle;
        if (restarts_written > 0 && cycle > restart_cycle) restart_cut = 1'b0;
        if (s_axis_tuser == 2'd1) begin
          header_beats.push_back(input_beats - 1);
          frame_open = 1'b1;
          headers_accepted++;
          if (measuring) measure_header = 1'b1;
        end else if (s_axis_tuser == 2'd3) begin
          frame_open = 1'b0;
        end
      end
      // A held header has already closed the open frame, whose partly
      // received slice can leave before the header is accepted.
      if (s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1 && s_axis_tuser == 2'd1) pm_in_header_held();
      if (s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1) begin
        in_stall_total++;
        if (measuring && measure_header) measure_in_stall++;
      end

      // output words
      if (m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1) out_stall_total++;
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
        if (!link_in_packet && m_axis_tdata == IDLE_WORD && !m_axis_tlast) begin
          idle_words_total++;
        end else begin
          link_in_packet = !m_axis_tlast;
        end
      end

      // register writes the model or the timeout tracker must see
      if (apb_done && pwrite === 1'b1 && pslverr !== 1'b1) begin
        if (paddr[12:2] == A_COMMAND[12:2] && pstrb[0] && pwdata[0]) begin
          restart_cut = frame_open;
          pm_in_restart();
          restarts_written++;
          restart_beats = input_beats;
          restart_cycle = cycle;
          first_beat_after_restart = -1;
          frame_open = 1'b0;
        end
        if (paddr[12:2] == A_IDLE_TIMEOUT[12:2]) begin
          for (int b = 0; b < 3; b++) if (pstrb[b]) idle_timeout_cfg[8*b+:8] = pwdata[8*b+:8];
        end
        if (paddr[12:2] == A_SH_ROI[12:2]) begin
          for (int b = 0; b < 4; b++) if (pstrb[b]) roi_shadow[8*b+:8] = pwdata[8*b+:8];
        end
        // a request in the cycle of the header that takes the pending one is lost
        if (paddr[12:2] == A_COMMAND[12:2] && pstrb[0] && pwdata[1] && !swap_taken) swap_pending = 1'b1;
      end
      if (apb_done && pwrite !== 1'b1 && pslverr !== 1'b1) begin
        if (paddr[12:2] == A_COMMAND[12:2] && prdata[0] === 1'b0) restart_cut = 1'b0;
        if (paddr[12:2] == A_STATUS[12:2] && prdata[2] === 1'b0) restart_cut = 1'b0;
      end
      if (apb_done) begin
        snap_after[EV_IDLE] = idle_words_total;
        snap_after[EV_IN]   = in_stall_total;
        snap_after[EV_OUT]  = out_stall_total;
      end

      // input idle timeout
      if (s_axis_tvalid !== 1'b1) idle_run++;
      else idle_run = 0;
      if (frame_open && idle_timeout_cfg != 0 && idle_run >= idle_timeout_cfg) begin
        pm_in_timeout();
        timeouts_seen++;
        frame_open = 1'b0;
      end

      // While the restart is in progress a held header or the idle timeout
      // can still close the frame it cut open.
      if (restart_cut && ((s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1 && s_axis_tuser == 2'd1) ||
                          (idle_timeout_cfg != 0 && idle_run >= idle_timeout_cfg))) begin
        pm_in_late_close();
        restart_cut = 1'b0;
      end

      if (measuring && link_occupancy() > peak_occupancy) peak_occupancy = link_occupancy();
    end
  end

  // Event counts at the last reset or clear: after its edge, and before it
  // and the edges ahead of it
  longint base_after[3];
  longint base_history[3][LAG_MAX+1];

  // Compares a counter that moves every cycle with this monitor's count. A
  // read returns the increments of the cycles before its own, and a clear
  // loses those of its own cycle.
  task automatic live_counter_check(input int n);
    /* verilator no_inline_task */
    longint value;
    longint expected[LAG_MAX+1];
    int     e;
    read_counter(n, value);
    #1;
    case (n)
      C_IDLE_WORDS:       e = EV_IDLE;
      C_IN_STALL_CYCLES:  e = EV_IN;
      default:            e = EV_OUT;
    endcase
    for (int lag = 0; lag <= LAG_MAX; lag++) begin
      expected[lag] = snap_history[e][lag] - ((lag == 0) ? base_after[e] : base_history[e][lag-1]);
      if (value == expected[lag]) return;
    end
    fail($sformatf("%s is %0d, expected %0d with the event counted in its own cycle, %0d or %0d with a lag of 1 or 2 cycles",
                   COUNTER_NAMES[n], value, expected[0], expected[1], expected[2]));
  endtask

  task automatic clear_counters();
    reg_write(A_COUNTER_CLEAR, 32'h1);
    #1;
    base_after   = snap_after;
    base_history = snap_history;
  endtask

  function automatic void base_from_totals();
    /* verilator no_inline_task */
    longint totals[3];
    totals[EV_IDLE] = idle_words_total;
    totals[EV_IN]   = in_stall_total;
    totals[EV_OUT]  = out_stall_total;
    base_after = totals;
    for (int e = 0; e < 3; e++) begin
      for (int lag = 0; lag <= LAG_MAX; lag++) base_history[e][lag] = totals[e];
    end
  endfunction

  task automatic measure_start();
    measuring        = 1'b1;
    measure_header   = 1'b0;
    measure_in_stall = 0;
    peak_occupancy   = 0;
  endtask

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // From edge 1 of a reset release on, every control output is known, also in
  // a run that starts from unknown state. Each output fails once, at its first
  // unknown value.
  localparam int CONTROLS = 6;
  localparam string CONTROL_NAMES[CONTROLS] = '{"s_axis_tready", "m_axis_tvalid", "m_axis_tlast",
                                                 "pready", "pslverr", "irq"};

  bit reset_released = 1'b0;
  bit control_failed[CONTROLS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_released <= 1'b0;
    end else begin
      logic [CONTROLS-1:0] controls;
      controls = {irq, pslverr, pready, m_axis_tlast, m_axis_tvalid, s_axis_tready};
      reset_released <= 1'b1;
      for (int n = 0; n < CONTROLS; n++) begin
        if ($isunknown(controls[n]) && !control_failed[n]) begin
          control_failed[n] = 1'b1;
          fail($sformatf("%s is %b at cycle %0d, %s reset release", CONTROL_NAMES[n], controls[n], cycle,
                         reset_released ? "after" : "at the first edge of"));
        end
      end
    end
  end

  // ==========================================================================
  // On-chip reference snapshot
  // ==========================================================================
  typedef struct {
    longint due;
    int     frame_number;
    int     width_blocks;
    int     height_blocks;
  } snapshot_t;

  snapshot_t snapshots[$];
  bit        snapshot_enable = 1'b0;
  int        snapshots_taken = 0;

  // The netlist has no memory names to read the snapshot from
`ifndef PAG_NETLIST
  function automatic bit [79:0] ref_word(input int y, input int xblk);
    int address;
    address = (y >> 1) * 32 + xblk;
    if (y % 2 == 0) return u_dut.u_refstore.u_bank0.mem[address][79:0];
    return u_dut.u_refstore.u_bank1.mem[address][79:0];
  endfunction

  function automatic void take_snapshot(input snapshot_t s);
    for (int y = 0; y < 8 * s.height_blocks; y++) begin
      for (int xblk = 0; xblk < s.width_blocks; xblk++) begin
        pm_chip_ref_word(s.frame_number, y, xblk, ref_word(y, xblk));
      end
    end
    snapshots_taken++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshots.delete();
    end else if (snapshot_enable) begin
      while (snapshots.size() > 0 && snapshots[0].due <= cycle) begin
        take_snapshot(snapshots[0]);
        void'(snapshots.pop_front());
      end
      if (u_dut.mode_bcode_hdr_valid === 1'b1 && u_dut.mode_bcode_hdr.kind == pag_pkg::REC_FRAME_END) begin
        snapshot_t s;
        s.due           = cycle + 2;
        s.frame_number  = int'(u_dut.seq_core_desc[u_dut.mode_bcode_hdr.tag].frame_number);
        s.width_blocks  = int'(u_dut.seq_core_desc[u_dut.mode_bcode_hdr.tag].hdr.cfg.roi_w_blocks);
        s.height_blocks = int'(u_dut.seq_core_desc[u_dut.mode_bcode_hdr.tag].hdr.cfg.roi_h_blocks);
        snapshots.push_back(s);
      end
    end
  end
`endif

  // ==========================================================================
  // Upset injection
  // ==========================================================================
  // The netlist keeps no memory or register names, so there every injector
  // fails the test that calls it.
`ifndef PAG_NETLIST
  // Uncorrectable is two flipped bits under SECDED and one under parity.
  task automatic ref_flip(input int y, input int xblk, input int first_bit, input int second_bit = -1);
    int address;
    address = (y >> 1) * 32 + xblk;
    if (y % 2 == 0) begin
      u_dut.u_refstore.u_bank0.mem[address][first_bit] = ~u_dut.u_refstore.u_bank0.mem[address][first_bit];
      if (second_bit >= 0)
        u_dut.u_refstore.u_bank0.mem[address][second_bit] = ~u_dut.u_refstore.u_bank0.mem[address][second_bit];
    end else begin
      u_dut.u_refstore.u_bank1.mem[address][first_bit] = ~u_dut.u_refstore.u_bank1.mem[address][first_bit];
      if (second_bit >= 0)
        u_dut.u_refstore.u_bank1.mem[address][second_bit] = ~u_dut.u_refstore.u_bank1.mem[address][second_bit];
    end
  endtask

  task automatic ref_uncorrectable(input int y, input int xblk);
    ref_flip(y, xblk, 3, RAD_HARD ? 47 : -1);
  endtask

  task automatic lb_flip(input int half, input int row, input int col, input int first_bit,
                         input int second_bit = -1);
    int address;
    address = half * 256 + row * 32 + col;
    u_dut.u_blockscan.u_lb_ram.mem[address][first_bit] = ~u_dut.u_blockscan.u_lb_ram.mem[address][first_bit];
    if (second_bit >= 0)
      u_dut.u_blockscan.u_lb_ram.mem[address][second_bit] = ~u_dut.u_blockscan.u_lb_ram.mem[address][second_bit];
  endtask

  function automatic logic [63:0] ob_word(input int address);
    /* verilator no_inline_task */
    int bank;
    int index;
    bank  = address % 4;
    index = address / 4;
    case (bank)
      0:       return 64'(u_dut.u_link.g_bank[0].u_ram.mem[index]);
      1:       return 64'(u_dut.u_link.g_bank[1].u_ram.mem[index]);
      2:       return 64'(u_dut.u_link.g_bank[2].u_ram.mem[index]);
      default: return 64'(u_dut.u_link.g_bank[3].u_ram.mem[index]);
    endcase
  endfunction

  task automatic ob_fill(input int address);
    case (address % 4)
      0:       u_dut.u_link.g_bank[0].u_ram.mem[address / 4] = '1;
      1:       u_dut.u_link.g_bank[1].u_ram.mem[address / 4] = '1;
      2:       u_dut.u_link.g_bank[2].u_ram.mem[address / 4] = '1;
      default: u_dut.u_link.g_bank[3].u_ram.mem[address / 4] = '1;
    endcase
  endtask

  task automatic ob_flip(input int address, input int first_bit, input int second_bit = -1);
    int bank;
    int index;
    bank  = address % 4;
    index = address / 4;
    for (int n = 0; n < 2; n++) begin
      int b;
      b = (n == 0) ? first_bit : second_bit;
      if (b < 0) continue;
      case (bank)
        0:       u_dut.u_link.g_bank[0].u_ram.mem[index][b] = ~u_dut.u_link.g_bank[0].u_ram.mem[index][b];
        1:       u_dut.u_link.g_bank[1].u_ram.mem[index][b] = ~u_dut.u_link.g_bank[1].u_ram.mem[index][b];
        2:       u_dut.u_link.g_bank[2].u_ram.mem[index][b] = ~u_dut.u_link.g_bank[2].u_ram.mem[index][b];
        default: u_dut.u_link.g_bank[3].u_ram.mem[index][b] = ~u_dut.u_link.g_bank[3].u_ram.mem[index][b];
      endcase
    end
  endtask

`else
  task automatic ref_flip(input int y, input int xblk, input int first_bit, input int second_bit = -1);
    fail("no reference upset can be placed in the netlist");
  endtask

  task automatic ref_uncorrectable(input int y, input int xblk);
    ref_flip(y, xblk, 3);
  endtask

  task automatic lb_flip(input int half, input int row, input int col, input int first_bit,
                         input int second_bit = -1);
    fail("no line buffer upset can be placed in the netlist");
  endtask

  function automatic logic [63:0] ob_word(input int address);
    /* verilator no_inline_task */
    fail("the output buffer cannot be read in the netlist");
    return 'x;
  endfunction

  task automatic ob_fill(input int address);
    fail("the output buffer cannot be written in the netlist");
  endtask

  task automatic ob_flip(input int address, input int first_bit, input int second_bit = -1);
    fail("no output buffer upset can be placed in the netlist");
  endtask
`endif

  // Flips one bit in copy 1 of a weight bank's SET_ID word and of byte 1 of
  // its W1 word UPSET_WEIGHT_WORD. The copies exist in the full RAD_HARD
  // build only, so the flip runs in a generate branch started by an event
  // and the other images still elaborate.
  localparam int UPSET_WEIGHT_WORD = 5;
  localparam int UPSET_SET_ID_WORD = 651;  // bank index of SET_ID
  localparam int UPSET_SET_ID_BIT  = 2;
  localparam int UPSET_WEIGHT_BIT  = 14;

  event shadow_upset;
  int   shadow_upset_bank = 0;
  int   shadow_upsets     = 0;

`ifndef PAG_NETLIST
  if (RAD_HARD && LATENT) begin : g_shadow_upset
    always @(shadow_upset) begin
      if (shadow_upset_bank == 0) begin
        u_dut.u_wstore.g_bank[0].u_bank.g_tmr.g_word[UPSET_SET_ID_WORD].u_word.g_tmr.copy1_q[UPSET_SET_ID_BIT] =
            ~u_dut.u_wstore.g_bank[0].u_bank.g_tmr.g_word[UPSET_SET_ID_WORD].u_word.g_tmr.copy1_q[UPSET_SET_ID_BIT];
        u_dut.u_wstore.g_bank[0].u_bank.g_tmr.g_word[UPSET_WEIGHT_WORD].u_word.g_tmr.copy1_q[UPSET_WEIGHT_BIT] =
            ~u_dut.u_wstore.g_bank[0].u_bank.g_tmr.g_word[UPSET_WEIGHT_WORD].u_word.g_tmr.copy1_q[UPSET_WEIGHT_BIT];
      end else begin
        u_dut.u_wstore.g_bank[1].u_bank.g_tmr.g_word[UPSET_SET_ID_WORD].u_word.g_tmr.copy1_q[UPSET_SET_ID_BIT] =
            ~u_dut.u_wstore.g_bank[1].u_bank.g_tmr.g_word[UPSET_SET_ID_WORD].u_word.g_tmr.copy1_q[UPSET_SET_ID_BIT];
        u_dut.u_wstore.g_bank[1].u_bank.g_tmr.g_word[UPSET_WEIGHT_WORD].u_word.g_tmr.copy1_q[UPSET_WEIGHT_BIT] =
            ~u_dut.u_wstore.g_bank[1].u_bank.g_tmr.g_word[UPSET_WEIGHT_WORD].u_word.g_tmr.copy1_q[UPSET_WEIGHT_BIT];
      end
      shadow_upsets++;
    end
  end
`endif

  // First stage of one reset synchronizer chain, set in place between clock
  // edges. The chains exist in the RAD_HARD=1 build only.
  event release_skew;
  int   release_skew_chain = 0;
  bit   release_skew_value = 1'b0;

`ifndef PAG_NETLIST
  if (RAD_HARD) begin : g_release_skew
    always @(release_skew) begin
      case (release_skew_chain)
        0: u_dut.u_rst_sync.g_tmr.chain0_q[0] = release_skew_value;
        1: u_dut.u_rst_sync.g_tmr.chain1_q[0] = release_skew_value;
        default: u_dut.u_rst_sync.g_tmr.chain2_q[0] = release_skew_value;
      endcase
    end
  end
`endif

  // ==========================================================================
  // Sequences
  // ==========================================================================
  // rst_n falls between clock edges and rises at a falling edge, so the next
  // rising edge is edge 1 of section 10.1.
  task automatic assert_reset();
    @(posedge clk);
    #3000;
    rst_n = 1'b0;
    snapshot_enable = 1'b0;
    snapshots_taken = 0;
    header_beats.delete();
    base_from_totals();
    pm_init(int'(LATENT), int'(RAD_HARD));
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    snapshot_enable = 1'b1;
  endtask

  task automatic reset_dut(input int low_cycles = 8);
    u_source.abort = 1'b1;
    assert_reset();
    u_source.idle(1);
    u_source.abort = 1'b0;
    u_sink.clear_stats();
    repeat (low_cycles) @(posedge clk);
    release_reset();
    wait_cycles(4);
    next_number = 0;
  endtask

  task automatic set_roi(input int width, input int height);
    /* verilator no_inline_task */
    reg_write(A_SH_ROI, (32'(height) << 16) | 32'(width));
    reg_write(A_COMMAND, 32'h2);
  endtask

  task automatic setup(input int width = 256, input int height = 256, input int flush = 64,
                       input int idle_timeout = 16384);
    reset_dut();
    flush_cycles = flush;
    reg_write(A_FLUSH_TIMEOUT, 32'(flush));
    if (idle_timeout != 16384) reg_write(A_IDLE_TIMEOUT, 32'(idle_timeout));
    if (width != 256 || height != 256) set_roi(width, height);
  endtask

  function automatic frame_c workload_frame(input int kind, input int index, input int width,
                                            input int height);
    /* verilator no_inline_task */
    frame_c f;
    f       = new(width, height, next_number);
    f.kind  = kind;
    f.seed  = seed;
    f.index = index;
    next_number++;
    return f;
  endfunction

  function automatic frame_c flat_frame(input int value, input int width, input int height);
    /* verilator no_inline_task */
    frame_c f;
    f            = new(width, height, next_number);
    f.content    = CONTENT_FLAT;
    f.flat_value = value;
    next_number++;
    return f;
  endfunction

  task automatic send_workload(input int kind, input int first_index, input int frames,
                               input int width, input int height);
    /* verilator no_inline_task */
    for (int i = 0; i < frames; i++) begin
      frame_c f;
      f = workload_frame(kind, first_index + i, width, height);
      u_source.send_frame(f);
    end
  endtask

  // Containers above 4,095 in a frame. The workload generator is shared with
  // the source, so a frame is counted only while the source is between frames.
  function automatic longint count_saturated(input frame_c f);
    /* verilator no_inline_task */
    longint n;
    n = 0;
    if (f.content == CONTENT_WORKLOAD) pm_wl_frame(f.kind, f.seed, f.index, f.width, f.height);
    for (int y = 0; y <= f.rows && y < f.height; y++) begin
      int columns;
      columns = (y < f.rows) ? f.width : 8 * f.partial_beats;
      for (int x = 0; x < columns && x < f.width; x++) n += (u_source.container(f, y, x) > 4095);
    end
    return n;
  endfunction

  // Waits until the link has sent every packet: nothing in the output buffer
  // and no packet for longer than the flush timeout and the pipeline.
  task automatic drain(input int frames_expected = -1, input bit keep_ready = 1'b0);
    /* verilator no_inline_task */
    int quiet;
    if (!keep_ready) u_sink.mode = READY_ALWAYS;
    quiet = 0;
    while (quiet < flush_cycles + 600 || (frames_expected >= 0 && pm_frames_decoded() < frames_expected)) begin
      @(posedge clk);
      if (link_occupancy() == 0 && !u_sink.in_packet) quiet++;
      else quiet = 0;
    end
    #1;
  endtask

  function automatic void check_sequence(input int first, input int count = -1);
    /* verilator no_inline_task */
    int n;
    n = u_sink.sequence_numbers.size();
    if (count >= 0 && n != count) fail($sformatf("%0d packets seen, expected %0d", n, count));
    foreach (u_sink.sequence_numbers[i]) begin
      if (u_sink.sequence_numbers[i] != ((first + i) & 16'hFFFF)) begin
        fail($sformatf("packet %0d has sequence number %0d, expected %0d",
                       i, u_sink.sequence_numbers[i], (first + i) & 16'hFFFF));
        break;
      end
    end
  endfunction

  task automatic check_frames_decoded(input int expected);
    /* verilator no_inline_task */
    check_value("frames decoded by the model", pm_frames_decoded(), expected);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_tests_stream.svh"
  `include "tb_tests_errors.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_regs.svh"
  `include "tb_tests_latent.svh"
  `include "tb_tests_hidden.svh"
  `include "tb_tests_norm.svh"
`ifndef PAG_NETLIST
  `include "tb_tests_slice.svh"
  `include "tb_tests_upset.svh"
  `include "tb_tests_upset_hang.svh"
  `include "tb_tests_wdog_reset.svh"
  `include "tb_tests_link_guard.svh"
  `include "tb_tests_fifo.svh"
  `include "tb_tests_monitor.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_probe_stream.svh"
  `include "tb_tests_probe_regs.svh"
  `include "tb_tests_probe_release.svh"
  `include "tb_tests_probe_close.svh"
  `include "tb_tests_probe_stall.svh"
  `include "tb_tests_probe_hidden.svh"
  `include "tb_tests_probe_wset.svh"
  `include "tb_tests_norm_regs.svh"
`endif

  // Each test runs in a branch of its own, which a simulator that inlines
  // tasks can compile as a function of its own.
  task automatic run_test();
    case (base_name)
      "smoke":                        fork test_smoke(); join
      "smoke_backpressure":           fork test_smoke_backpressure(); join
      "workload_200":                 fork test_workload(200); join
      "workload_20":                  fork test_workload(20); join
      "flush_single_frame":           fork test_flush_single_frame(); join
      "roi_one_block":                fork test_roi_one_block(); join
      "roi_odd":                      fork test_roi_odd(); join
      "roi_change":                   fork test_roi_change(); join
      "refresh_rows":                 fork test_refresh_rows(); join
      "rate_control":                 fork test_rate_control(); join
      "noise_intra_backpressure":     fork test_noise_intra_backpressure(); join
      "saturated_beam_off":           fork test_saturated_beam_off(); join
      "roi_tall_missing":             fork test_roi_tall_missing(); join
      "refresh_missing_slice":        fork test_refresh_missing_slice(); join
      "packet_drop":                  fork test_packet_drop(); join
      "err_bad_crc":                  fork test_err_bad_crc(); join
      "err_short_row":                fork test_err_short_row(); join
      "err_long_row":                 fork test_err_long_row(); join
      "err_wrong_index":              fork test_err_wrong_index(); join
      "err_missing_rows":             fork test_err_missing_rows(); join
      "err_missing_trailer":          fork test_err_missing_trailer(); join
      "err_idle_timeout":             fork test_err_idle_timeout(); join
      "err_early_header":             fork test_err_early_header(); join
      "err_out_of_frame":             fork test_err_out_of_frame(); join
      "err_crc_then_missing_trailer": fork test_err_crc_then_missing_trailer(); join
      "err_ref_double_skip":          fork test_err_ref_double_skip(); join
      "err_lb_double":                fork test_err_lb_double(); join
      "err_single_corrected":         fork test_err_single_corrected(); join
      "err_ob_double":                fork test_err_ob_double(); join
      "reset_mid_frame":              fork test_reset_mid_frame(); join
      "restart_mid_frame":            fork test_restart_mid_frame(); join
`ifndef PAG_NETLIST
      "restart_after_end":            fork test_restart_after_end(); join
      "reset_release_skew":           fork test_reset_release_skew(); join
      "abort_truncated_end":          fork test_abort_truncated_end(); join
      "restart_truncated_close":      fork test_restart_truncated_close(); join
      "restart_truncated_kinds":      fork test_restart_truncated_kinds(); join
      "restart_log_same_cycle":       fork test_restart_log_same_cycle(); join
`endif
      "registers":                    fork test_registers(); join
      "swap_lock":                    fork test_swap_lock(); join
      "counters_irq":                 fork test_counters_irq(); join
      "bank_count_empty_frame":       fork test_bank_count_empty_frame(); join
      default: begin
        bit found;
        run_tests_latent(found);
        if (!found) run_tests_hidden(found);
        if (!found) run_tests_norm(found);
`ifndef PAG_NETLIST
        if (!found) run_tests_upset(found);
        if (!found) run_tests_upset_hang(found);
        if (!found) run_tests_wdog_reset(found);
        if (!found) run_tests_link_guard(found);
        if (!found) run_tests_fifo(found);
        if (!found) run_tests_monitor(found);
        if (!found) run_tests_cover(found);
        if (!found) run_tests_probe_stream(found);
        if (!found) run_tests_probe_regs(found);
        if (!found) run_tests_probe_release(found);
        if (!found) run_tests_probe_close(found);
        if (!found) run_tests_probe_stall(found);
        if (!found) run_tests_probe_hidden(found);
        if (!found) run_tests_probe_wset(found);
        if (!found) run_tests_slice(found);
        if (!found) run_tests_norm_regs(found);
`endif
        if (!found) fail($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask

  function automatic longint cycle_budget(input string name);
    case (name)
      "workload_200":          return 2_000_000;
      "workload_20":           return 250_000;
      "refresh_missing_slice": return 400_000;
      "saturated_beam_off":    return 200_000;
      "noise_intra_backpressure": return 300_000;
      "rate_control":          return 300_000;
      "err_single_corrected":  return 300_000;
      "restart_truncated_close": return 200_000;
      "restart_truncated_kinds": return 700_000;
      "restart_log_same_cycle": return 400_000;
      default:                 return 150_000;
    endcase
  endfunction

  task automatic finish_test();
    /* verilator no_inline_task */
    int model_errors;
    finished = 1'b1;
    model_errors = pm_errors();
    $display("summary %s: cycles %0d, beats in %0d, packets %0d, idle words %0d, frames decoded %0d",
             test_name, cycle, input_beats, u_sink.packets, u_sink.idle_words, pm_frames_decoded());
    if (model_errors != 0) begin
      fail($sformatf("the model found %0d mismatches", model_errors));
      for (int n = 0; n < model_errors && n < 10; n++) $display("  model: %s", pm_error_text(n));
    end
    if (u_sink.protocol_errors != 0) fail($sformatf("%0d output protocol errors", u_sink.protocol_errors));
    if (u_sink.model_rejects != 0) fail($sformatf("the model rejected %0d output words", u_sink.model_rejects));
    if (failures == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s", test_name);
`ifdef VERILATOR
      $error("%0d checks failed", failures);
`endif
    end
    $finish;
  endtask

  always @(posedge clk) begin
    if (!finished && cycle > max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      $display("state: s_axis valid %b ready %b, source jobs %0d of %0d, frame row %0d, m_axis valid %b ready %b, occupancy %0d, APB requests %0d of %0d",
               s_axis_tvalid, s_axis_tready, u_source.jobs_done, u_source.jobs_submitted, u_source.frame_row,
               m_axis_tvalid, m_axis_tready, link_occupancy(), u_apb.responses, u_apb.requests);
      finish_test();
    end
  end

  // NAME_seedN is test NAME registered again on seed N, where that seed
  // found a fault that the registered seed misses
  function automatic string without_seed_suffix(input string name);
    int digits_start;
    digits_start = name.len();
    while (digits_start > 0 && name[digits_start-1] >= 8'h30 && name[digits_start-1] <= 8'h39) digits_start--;
    if (digits_start == name.len() || digits_start < 6) return name;
    if (name.substr(digits_start - 5, digits_start - 1) != "_seed") return name;
    return name.substr(0, digits_start - 6);
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // NAME_rh0 is test NAME on a RAD_HARD=0 build, NAME_lite on a LATENT=0
    // build, and NAME_lite_rh0 on both
    base_name = test_name;
    base_name = without_seed_suffix(base_name);
    if (base_name.len() > 7 && base_name.substr(base_name.len() - 7, base_name.len() - 1) == "_voters") begin
      base_name = base_name.substr(0, base_name.len() - 8);
`ifndef PAG_VOTER_CHECKERS
      fail($sformatf("%s needs the voter checkers", test_name));
`endif
    end
    if (base_name.len() > 4 && base_name.substr(base_name.len() - 4, base_name.len() - 1) == "_rh0") begin
      base_name = base_name.substr(0, base_name.len() - 5);
      if (RAD_HARD) fail($sformatf("%s needs a RAD_HARD=0 build", test_name));
    end
    if (base_name.len() > 5 && base_name.substr(base_name.len() - 5, base_name.len() - 1) == "_lite") begin
      base_name = base_name.substr(0, base_name.len() - 6);
      if (LATENT) fail($sformatf("%s needs a LATENT=0 build", test_name));
    end
    max_cycles = cycle_budget(base_name);

    // A falling edge before the first clock edge, so that every flop with an
    // asynchronous reset is reset from its random start state
    #1000;
    rst_n = 1'b0;
    pm_init(int'(LATENT), int'(RAD_HARD));
    $display("test %s seed %0d LATENT %0d RAD_HARD %0d", test_name, seed, LATENT, RAD_HARD);
    run_test();
    finish_test();
  end

endmodule
