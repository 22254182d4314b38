// ============================================================================
// tb_refstore.sv : reference store unit test
// ============================================================================

module tb_refstore;

  timeunit 1ns; timeprecision 1ps;

  import pag_pkg::*;

  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_refstore";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int Slots = 6000;
  localparam int ResetSlot = 2600;
  localparam int ResetCycles = 3;
  localparam longint WatchdogCycles = 200_000;
  localparam int CheckWidth = ecc_check_w(LINE_W, RAD_HARD);
  localparam int WordWidth = LINE_W + CheckWidth;
  localparam int Rows = MAX_BLOCKS * BLK_DIM;
  localparam int Words = Rows * MAX_BLOCKS;
  localparam int WriteBack = 43;  // admission to write-back request, and D
  localparam int HazardSlots = 5;  // floor(D / 8) earlier slots
  localparam int Flights = 8;
  localparam int FlightCycles = WriteBack + 1 + BLK_DIM + 2;
  localparam int PoolSize = 4;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [LINE_W-1:0] data_t;

  typedef enum int {
    WORD_UNKNOWN,
    WORD_CLEAN,
    WORD_SINGLE,
    WORD_DOUBLE
  } word_state_e;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                clk;
  logic                rst_n;
  logic          [2:0] rst_tmr_n;
  rec_t                rec;
  wb_t                 wb;
  logic                line_valid;
  line_t               line;
  logic                ded;
  logic                poison;
  refstore_evt_t       evt;
  log_req_t            log_req;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  pag_refstore #(
      .RAD_HARD(RAD_HARD)
  ) u_refstore (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_tmr_n               (rst_tmr_n),
      .seq_core_rec            (rec),
      .mode_refstore_wb        (wb),
      .refstore_mode_line_valid(line_valid),
      .refstore_mode_line      (line),
      .refstore_mode_ded       (ded),
      .refstore_mode_poison    (poison),
      .refstore_mon_evt        (evt),
      .refstore_mon_log        (log_req)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Hsiao columns: odd weights from 3 up, in increasing value within a weight
  int unsigned hsiao_column[                 LINE_W];

  data_t       model_data  [                  Words];  // clean contents
  word_t       model_stored[                  Words];  // stored bits, upsets included
  word_state_e model_state [                  Words];
  bit          model_poison[MAX_BLOCKS * MAX_BLOCKS];

  function automatic void build_columns();
    int count;
    count = 0;
    for (int weight = 3; weight <= CheckWidth; weight += 2) begin
      for (int value = 0; value < (1 << CheckWidth); value++) begin
        if ($countones(value) == weight && count < LINE_W) begin
          hsiao_column[count] = value;
          count++;
        end
      end
    end
  endfunction

  function automatic word_t encode(input data_t data);
    logic [CheckWidth-1:0] check;
    check = '0;
    if (RAD_HARD) begin
      for (int position = 0; position < LINE_W; position++) begin
        if (data[position]) check ^= CheckWidth'(hsiao_column[position]);
      end
    end else begin
      check = CheckWidth'(^data);
    end
    return {check, data};
  endfunction

  function automatic int word_index(input int brow, input int line_index, input int bcol);
    return (brow * BLK_DIM + line_index) * MAX_BLOCKS + bcol;
  endfunction

  function automatic int bank_of(input int line_index);
    return line_index % 2;
  endfunction

  function automatic int address_of(input int brow, input int line_index, input int bcol);
    return ((brow * BLK_DIM + line_index) / 2) * MAX_BLOCKS + bcol;
  endfunction

  function automatic word_t memory_word(input int bank, input int address);
    return (bank == 0) ? u_refstore.u_bank0.mem[address] : u_refstore.u_bank1.mem[address];
  endfunction

  function automatic data_t random_data();
    line_t value;
    for (int pixel = 0; pixel < LINE_PIX; pixel++) begin
      value[pixel] = IDX_W'($urandom_range(IDX_MAX));
    end
    return data_t'(value);
  endfunction

  // ==========================================================================
  // Blocks in flight
  // ==========================================================================
  bit          flight_active        [                Flights];
  longint      flight_admit         [                Flights];
  int          flight_brow          [                Flights];
  int          flight_bcol          [                Flights];
  bit          flight_ignore        [                Flights];
  bit          flight_abort         [                Flights];
  bit          flight_intra         [                Flights];
  bit          flight_keep          [                Flights];
  bit          flight_poison        [                Flights];
  bit          flight_logged        [                Flights];
  bit          flight_had_ded       [                Flights];
  data_t       flight_read_data     [                Flights] [BLK_DIM];
  word_state_e flight_read_state    [                Flights] [BLK_DIM];
  data_t       flight_wb_data       [                Flights] [BLK_DIM];
  int          flight_next;

  // ==========================================================================
  // Run state and coverage
  // ==========================================================================
  longint      cycle;
  longint      anchor;
  longint      last_slot_cycle;
  int          slot_count;
  int          errors;
  bit          in_reset;
  bit          reset_pending;
  int          reset_countdown;
  bit          first_after_reset;
  int          history_brow         [           HazardSlots];
  int          history_bcol         [           HazardSlots];
  bit          history_valid        [           HazardSlots];
  bit          slot_block_valid;
  int          slot_block_brow;
  int          slot_block_bcol;
  longint      upset_cycle;
  int          pool_brow            [               PoolSize];
  int          pool_bcol            [               PoolSize];
  longint      last_admit           [MAX_BLOCKS * MAX_BLOCKS];

  int          cover_blocks;
  int          cover_repeat_next;
  int          cover_corrected;
  int          cover_uncorrectable;
  int          cover_ignored_errors;
  int          cover_poison_forced;
  int          cover_poison_cleared;
  int          cover_rewrites;
  int          cover_aborts;
  int          cover_logs;
  int          cover_upsets;
  int          cover_first_cycle;

  // Monitor outputs follow the line outputs by one cycle
  bit          event_ded;
  bit          event_corrected;
  bit          event_log;
  int          event_brow;
  int          event_bcol;

  task automatic fail(input string message);
    errors++;
    $error("%s cycle %0d: %s", Name, cycle, message);
  endtask

  // ==========================================================================
  // Mid-cycle work: memory checks, bank pins, upsets, reset
  // ==========================================================================
  task automatic check_bank_pins();
    bit          expect_en  [2];
    bit          expect_we  [2];
    int          expect_addr[2];
    logic        pin_en     [2];
    logic        pin_we     [2];
    logic [11:0] pin_addr   [2];
    int          offset;
    int          line_index;
    int          bank;

    for (int b = 0; b < 2; b++) begin
      expect_en[b]   = 1'b0;
      expect_we[b]   = 1'b0;
      expect_addr[b] = 0;
    end
    for (int f = 0; f < Flights; f++) begin
      if (!flight_active[f]) continue;
      offset = int'(cycle - flight_admit[f]);
      if (offset >= 1 && offset <= BLK_DIM) begin
        line_index = offset - 1;
        bank = bank_of(line_index);
        if (expect_en[bank]) fail("schedule puts two accesses in one bank");
        expect_en[bank]   = 1'b1;
        expect_addr[bank] = address_of(flight_brow[f], line_index, flight_bcol[f]);
      end
      if (!flight_abort[f] && offset >= WriteBack + 1 && offset <= WriteBack + BLK_DIM) begin
        line_index = offset - WriteBack - 1;
        bank = bank_of(line_index);
        if (expect_en[bank]) fail("schedule puts two accesses in one bank");
        expect_en[bank]   = 1'b1;
        expect_we[bank]   = 1'b1;
        expect_addr[bank] = address_of(flight_brow[f], line_index, flight_bcol[f]);
      end
    end

    pin_en[0]   = u_refstore.u_bank0.en_i;
    pin_we[0]   = u_refstore.u_bank0.we_i;
    pin_addr[0] = u_refstore.u_bank0.addr_i;
    pin_en[1]   = u_refstore.u_bank1.en_i;
    pin_we[1]   = u_refstore.u_bank1.we_i;
    pin_addr[1] = u_refstore.u_bank1.addr_i;
    for (int b = 0; b < 2; b++) begin
      if (pin_en[b] !== expect_en[b]) begin
        fail($sformatf("bank %0d enable %b, expected %b", b, pin_en[b], expect_en[b]));
      end else if (expect_en[b]) begin
        if (pin_we[b] !== expect_we[b]) begin
          fail($sformatf("bank %0d write %b, expected %b", b, pin_we[b], expect_we[b]));
        end
        if (pin_addr[b] !== 12'(expect_addr[b])) begin
          fail($sformatf("bank %0d address %0d, expected %0d", b, pin_addr[b], expect_addr[b]));
        end
      end
    end
  endtask

  // word written in the previous cycle holds data and its own check bits
  task automatic check_written_words();
    int    offset;
    int    line_index;
    int    index;
    word_t stored;
    for (int f = 0; f < Flights; f++) begin
      if (!flight_active[f] || flight_abort[f]) continue;
      offset = int'(cycle - flight_admit[f]);
      if (offset >= WriteBack + 2 && offset <= WriteBack + BLK_DIM + 1) begin
        line_index = offset - WriteBack - 2;
        index = word_index(flight_brow[f], line_index, flight_bcol[f]);
        stored = memory_word(bank_of(line_index),
                             address_of(flight_brow[f], line_index, flight_bcol[f]));
        if (stored !== model_stored[index]) begin
          fail($sformatf(
               "block (%0d,%0d) line %0d stored %h, expected %h",
               flight_brow[f],
               flight_bcol[f],
               line_index,
               stored,
               model_stored[index]
               ));
        end
      end
    end
  endtask

  // flip one or two bits of a clean word just before its read
  task automatic inject_errors();
    int    offset;
    int    line_index;
    int    index;
    int    chance;
    int    first;
    int    second;
    word_t value;
    for (int f = 0; f < Flights; f++) begin
      if (!flight_active[f]) continue;
      offset = int'(cycle - flight_admit[f]);
      if (offset < 1 || offset > BLK_DIM) continue;
      line_index = offset - 1;
      index = word_index(flight_brow[f], line_index, flight_bcol[f]);
      if (model_state[index] != WORD_CLEAN) continue;
      chance = $urandom_range(99);
      if (chance >= 10) continue;
      value = model_stored[index];
      first = $urandom_range(WordWidth - 1);
      value[first] = !value[first];
      if (RAD_HARD && chance < 4) begin
        second = $urandom_range(WordWidth - 2);
        if (second >= first) second++;
        value[second] = !value[second];
        model_state[index] = WORD_DOUBLE;
      end else begin
        model_state[index] = WORD_SINGLE;
      end
      model_stored[index] = value;
      if (bank_of(line_index) == 0) begin
        u_refstore.u_bank0.mem[address_of(flight_brow[f], line_index, flight_bcol[f])] <= value;
      end else begin
        u_refstore.u_bank1.mem[address_of(flight_brow[f], line_index, flight_bcol[f])] <= value;
      end
    end
  endtask

  task automatic clear_flights();
    for (int f = 0; f < Flights; f++) flight_active[f] = 1'b0;
    for (int h = 0; h < HazardSlots; h++) history_valid[h] = 1'b0;
    for (int b = 0; b < MAX_BLOCKS * MAX_BLOCKS; b++) model_poison[b] = 1'b0;
  endtask

  task automatic negedge_work();
    if (reset_pending) begin
      reset_pending   = 1'b0;
      in_reset        = 1'b1;
      reset_countdown = ResetCycles;
      rst_n           = 1'b0;
      rst_tmr_n       = '0;
      clear_flights();
      return;
    end
    if (in_reset) begin
      reset_countdown--;
      if (reset_countdown == 0) begin
        rst_n             = 1'b1;
        rst_tmr_n         = '1;
        in_reset          = 1'b0;
        first_after_reset = 1'b1;
        anchor            = cycle + 1;
      end
      return;
    end
    check_written_words();
    check_bank_pins();
    inject_errors();
  endtask

  // ==========================================================================
  // End of cycle: outputs, model updates
  // ==========================================================================
  task automatic check_outputs();
    bit          expect_valid;
    bit          expect_ded;
    bit          expect_corrected;
    bit          expect_log;
    bit          check_poison_bit;
    bit          expect_poison;
    bit          check_data;
    data_t       expect_data;
    int          expect_brow;
    int          expect_bcol;
    int          offset;
    int          line_index;
    word_state_e state;
    bit          bad;

    expect_valid     = 1'b0;
    expect_ded       = 1'b0;
    expect_corrected = 1'b0;
    expect_log       = 1'b0;
    check_poison_bit = 1'b0;
    expect_poison    = 1'b0;
    check_data       = 1'b0;
    expect_data      = '0;
    expect_brow      = 0;
    expect_bcol      = 0;

    for (int f = 0; f < Flights; f++) begin
      if (!flight_active[f]) continue;
      offset = int'(cycle - flight_admit[f]);
      if (offset < LAT_READ || offset >= LAT_READ + BLK_DIM) continue;
      line_index   = offset - LAT_READ;
      state        = flight_read_state[f][line_index];
      expect_valid = 1'b1;
      expect_brow  = flight_brow[f];
      expect_bcol  = flight_bcol[f];
      if (line_index == 0) begin
        check_poison_bit = 1'b1;
        expect_poison    = flight_poison[f];
        if (expect_poison) cover_poison_forced++;
      end
      bad = (state == WORD_DOUBLE) || (!RAD_HARD && state == WORD_SINGLE);
      if (state == WORD_CLEAN || (RAD_HARD && state == WORD_SINGLE)) begin
        check_data  = 1'b1;
        expect_data = flight_read_data[f][line_index];
      end
      if (!flight_ignore[f]) begin
        expect_ded       = bad;
        expect_corrected = RAD_HARD && state == WORD_SINGLE;
        if (bad && !flight_logged[f]) begin
          expect_log       = 1'b1;
          flight_logged[f] = 1'b1;
        end
        if (bad) flight_had_ded[f] = 1'b1;
      end else if (state == WORD_SINGLE || state == WORD_DOUBLE) begin
        cover_ignored_errors++;
      end
      if (expect_corrected) cover_corrected++;
      if (expect_ded) cover_uncorrectable++;
      if (expect_log) cover_logs++;
    end

    if (line_valid !== expect_valid) fail($sformatf("line valid %b", line_valid));
    if (ded !== expect_ded) fail($sformatf("ded %b, expected %b", ded, expect_ded));
    if (evt.ref_uncorrectable !== event_ded) begin
      fail($sformatf("uncorrectable event %b, expected %b", evt.ref_uncorrectable, event_ded));
    end
    if (evt.ref_corrected !== event_corrected) begin
      fail($sformatf("corrected event %b, expected %b", evt.ref_corrected, event_corrected));
    end
    if (check_data && line !== line_t'(expect_data)) begin
      fail($sformatf("line %h, expected %h", line, expect_data));
    end
    if (check_poison_bit && poison !== expect_poison) begin
      fail($sformatf("poison %b, expected %b", poison, expect_poison));
    end
    if (!expect_valid && poison !== 1'b0) fail("poison outside a read line");
    if (log_req.valid !== event_log) begin
      fail($sformatf("log valid %b, expected %b", log_req.valid, event_log));
    end else if (event_log) begin
      if (log_req.code !== LOG_REF_UNCORR) fail($sformatf("log code %h", log_req.code));
      if (log_req.detail !== 24'((event_bcol << 5) | event_brow)) begin
        fail($sformatf("log detail %h for block (%0d,%0d)", log_req.detail, event_brow, event_bcol
             ));
      end
    end
    event_ded       = expect_ded;
    event_corrected = expect_corrected;
    event_log       = expect_log;
    event_brow      = expect_brow;
    event_bcol      = expect_bcol;
    if (evt.tmr_error !== (upset_cycle == cycle - 1)) begin
      fail($sformatf("tmr error %b", evt.tmr_error));
    end
  endtask

  task automatic check_quiet_in_reset();
    if (line_valid !== 1'b0 || ded !== 1'b0 || poison !== 1'b0 || evt !== '0
        || log_req.valid !== 1'b0) begin
      fail("outputs active in reset");
    end
    event_ded       = 1'b0;
    event_corrected = 1'b0;
    event_log       = 1'b0;
  endtask

  task automatic update_model();
    int offset;
    int line_index;
    int index;
    int block;
    bit set_mask   [MAX_BLOCKS * MAX_BLOCKS];
    bit clear_mask [MAX_BLOCKS * MAX_BLOCKS];

    for (int b = 0; b < MAX_BLOCKS * MAX_BLOCKS; b++) begin
      set_mask[b]   = 1'b0;
      clear_mask[b] = 1'b0;
    end

    for (int f = 0; f < Flights; f++) begin
      if (!flight_active[f]) continue;
      offset = int'(cycle - flight_admit[f]);
      block  = flight_brow[f] * MAX_BLOCKS + flight_bcol[f];

      // poison as seen at admission
      if (offset == 0) flight_poison[f] = model_poison[block];

      // read sees the word after this cycle's upsets and before its writes
      if (offset >= 1 && offset <= BLK_DIM) begin
        line_index = offset - 1;
        index = word_index(flight_brow[f], line_index, flight_bcol[f]);
        flight_read_state[f][line_index] = model_state[index];
        flight_read_data[f][line_index] = model_data[index];
      end

      // poison set by a read error one cycle after the error reaches the outputs
      if (offset >= LAT_READ && offset < LAT_READ + BLK_DIM && !flight_ignore[f]) begin
        line_index = offset - LAT_READ;
        if (flight_read_state[f][line_index] == WORD_DOUBLE
            || (!RAD_HARD && flight_read_state[f][line_index] == WORD_SINGLE)) begin
          set_mask[block] = 1'b1;
        end
      end

      // first write-back line of an INTRA block clears poison
      if (!flight_abort[f] && offset == WriteBack && flight_intra[f]) begin
        clear_mask[block] = 1'b1;
      end

      // SRAM write of this cycle
      if (!flight_abort[f] && offset >= WriteBack + 1 && offset <= WriteBack + BLK_DIM) begin
        line_index = offset - WriteBack - 1;
        index = word_index(flight_brow[f], line_index, flight_bcol[f]);
        if (model_state[index] == WORD_SINGLE && flight_wb_data[f][line_index] == model_data[index]) begin
          cover_rewrites++;
        end
        model_data[index]   = flight_wb_data[f][line_index];
        model_stored[index] = encode(flight_wb_data[f][line_index]);
        model_state[index]  = WORD_CLEAN;
      end

      if (offset > FlightCycles) flight_active[f] = 1'b0;
    end

    // set wins over clear
    for (int b = 0; b < MAX_BLOCKS * MAX_BLOCKS; b++) begin
      if (clear_mask[b] && model_poison[b]) cover_poison_cleared++;
      if (clear_mask[b]) model_poison[b] = 1'b0;
      if (set_mask[b]) model_poison[b] = 1'b1;
    end
  endtask

  // ==========================================================================
  // Stimulus for the next cycle
  // ==========================================================================
  function automatic bit hazard(input int brow, input int bcol);
    for (int h = 0; h < HazardSlots; h++) begin
      if (history_valid[h] && history_brow[h] == brow && history_bcol[h] == bcol) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic issue_block(input longint admit);
    int brow;
    int bcol;
    int tries;
    int pick;
    int f;
    int block;
    bit unknown;

    tries = 0;
    do begin
      if ($urandom_range(99) < 40) begin
        pick = $urandom_range(PoolSize - 1);
        brow = pool_brow[pick];
        bcol = pool_bcol[pick];
      end else begin
        brow = $urandom_range(MAX_BLOCKS - 1);
        bcol = $urandom_range(MAX_BLOCKS - 1);
      end
      tries++;
    end while (hazard(
        brow, bcol
    ) && tries < 20);
    if (hazard(brow, bcol)) return;

    f = flight_next;
    flight_next = (flight_next + 1) % Flights;
    if (flight_active[f]) fail("too many blocks in flight");

    unknown = 1'b0;
    for (int r = 0; r < BLK_DIM; r++) begin
      if (model_state[word_index(brow, r, bcol)] == WORD_UNKNOWN) unknown = 1'b1;
    end

    flight_active[f]  = 1'b1;
    flight_admit[f]   = admit;
    flight_brow[f]    = brow;
    flight_bcol[f]    = bcol;
    flight_abort[f]   = ($urandom_range(99) < 8);
    flight_ignore[f]  = flight_abort[f] || unknown || ($urandom_range(99) < 12);
    flight_intra[f]   = ($urandom_range(99) < 50);
    flight_keep[f]    = ($urandom_range(99) < 50);
    flight_poison[f]  = 1'b0;
    flight_logged[f]  = 1'b0;
    flight_had_ded[f] = 1'b0;

    block = brow * MAX_BLOCKS + bcol;
    if (last_admit[block] >= 0 && admit - last_admit[block] == (HazardSlots + 1) * SLOT_CYCLES) begin
      cover_repeat_next++;
    end
    last_admit[block] = admit;
    cover_blocks++;
    if (flight_abort[f]) cover_aborts++;
    if (first_after_reset) cover_first_cycle++;

    rec            <= '0;
    rec.valid      <= 1'b1;
    rec.kind       <= REC_BLOCK;
    rec.tag        <= TAG_W'($urandom_range(NUM_TAGS - 1));
    rec.brow       <= BCOORD_W'(brow);
    rec.bcol       <= BCOORD_W'(bcol);
    rec.half       <= 1'($urandom_range(1));
    rec.first      <= 1'($urandom_range(1));
    rec.last       <= 1'($urandom_range(1));
    rec.owed       <= 1'($urandom_range(1));
    rec.bad_rows   <= 8'($urandom_range(255));
    rec.ecc_ignore <= flight_ignore[f];
    rec.abort_skip <= flight_abort[f];

    slot_block_valid = 1'b1;
    slot_block_brow  = brow;
    slot_block_bcol  = bcol;
  endtask

  task automatic issue_control();
    rec           <= '0;
    rec.valid     <= 1'b1;
    rec.kind      <= rec_kind_e'(2'($urandom_range(1, 3)));
    rec.tag       <= TAG_W'($urandom_range(NUM_TAGS - 1));
    rec.brow      <= BCOORD_W'($urandom_range(MAX_BLOCKS - 1));
    rec.bcol      <= BCOORD_W'($urandom_range(MAX_BLOCKS - 1));
    rec.truncated <= 1'($urandom_range(1));
    rec.aborted   <= 1'($urandom_range(1));
  endtask

  task automatic drive_inputs();
    longint next;
    int     offset;
    int     line_index;
    int     choice;
    data_t  pix;
    bit     driven;

    next = cycle + 1;
    rec <= '0;
    wb  <= '0;

    // write-back lines due in the next cycle
    driven = 1'b0;
    for (int f = 0; f < Flights; f++) begin
      if (!flight_active[f] || flight_abort[f]) continue;
      offset = int'(next - flight_admit[f]);
      if (offset < WriteBack || offset >= WriteBack + BLK_DIM) continue;
      line_index = offset - WriteBack;
      if (line_index == 0 && flight_had_ded[f]) begin
        // uncorrectable blocks are mostly rewritten INTRA, sometimes left poisoned
        flight_intra[f] = ($urandom_range(99) < 70);
      end
      if (flight_keep[f] && (flight_read_state[f][line_index] == WORD_CLEAN
                             || (RAD_HARD && flight_read_state[f][line_index] == WORD_SINGLE))) begin
        pix = flight_read_data[f][line_index];
      end else begin
        pix = random_data();
      end
      flight_wb_data[f][line_index] = pix;
      if (driven) fail("two write-back lines in one cycle");
      driven = 1'b1;
      wb.valid <= 1'b1;
      wb.brow  <= BCOORD_W'(flight_brow[f]);
      wb.bcol  <= BCOORD_W'(flight_bcol[f]);
      wb.line  <= LINE_IDX_W'(line_index);
      wb.pix   <= line_t'(pix);
      wb.intra <= flight_intra[f];
    end

    // slot start
    if (in_reset || reset_pending || next < anchor || (next - anchor) % SLOT_CYCLES != 0) return;
    if (slot_count >= Slots) return;
    slot_count++;
    last_slot_cycle = next;

    if (slot_count == ResetSlot) begin
      reset_pending = 1'b1;
      return;
    end

    // blocks of the previous HazardSlots slots are excluded
    slot_block_valid = 1'b0;
    choice = $urandom_range(99);
    if (first_after_reset || choice >= 25) begin
      issue_block(next);
    end else if (choice >= 12) begin
      issue_control();
    end
    first_after_reset = 1'b0;

    for (int h = HazardSlots - 1; h > 0; h--) begin
      history_valid[h] = history_valid[h-1];
      history_brow[h]  = history_brow[h-1];
      history_bcol[h]  = history_bcol[h-1];
    end
    history_valid[0] = slot_block_valid;
    history_brow[0]  = slot_block_brow;
    history_bcol[0]  = slot_block_bcol;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  task automatic final_sweep();
    word_t stored;
    int    checked;
    checked = 0;
    for (int brow = 0; brow < MAX_BLOCKS; brow++) begin
      for (int r = 0; r < BLK_DIM; r++) begin
        for (int bcol = 0; bcol < MAX_BLOCKS; bcol++) begin
          if (model_state[word_index(brow, r, bcol)] == WORD_UNKNOWN) continue;
          stored = memory_word(bank_of(r), address_of(brow, r, bcol));
          if (stored !== model_stored[word_index(brow, r, bcol)]) begin
            fail($sformatf(
                 "final word of block (%0d,%0d) line %0d is %h, expected %h",
                 brow,
                 bcol,
                 r,
                 stored,
                 model_stored[word_index(
                     brow, r, bcol
                 )]
                 ));
          end
          checked++;
        end
      end
    end
    $display("%s: final sweep compared %0d words", Name, checked);
  endtask

  task automatic require(input string what, input int count, input int minimum);
    $display("%s: %s %0d", Name, what, count);
    if (count < minimum) fail($sformatf("coverage of %s is %0d, below %0d", what, count, minimum));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    slot_count = 0;
    flight_next = 0;
    upset_cycle = -10;
    in_reset = 1'b1;
    reset_pending = 1'b0;
    reset_countdown = ResetCycles + 2;
    first_after_reset = 1'b0;
    anchor = 1 << 30;
    last_slot_cycle = 0;
    build_columns();
    for (int w = 0; w < Words; w++) begin
      model_state[w]  = WORD_UNKNOWN;
      model_data[w]   = '0;
      model_stored[w] = '0;
    end
    for (int b = 0; b < MAX_BLOCKS * MAX_BLOCKS; b++) last_admit[b] = -1;
    pool_brow = '{3, 3, 17, 31};
    pool_bcol = '{7, 8, 0, 31};
    clear_flights();

    rst_n     = 1'b0;
    rst_tmr_n = '0;
    rec       = '0;
    wb        = '0;

    while (slot_count < Slots || cycle < last_slot_cycle + FlightCycles + SLOT_CYCLES) begin
      @(negedge clk);
      negedge_work();
      @(posedge clk);
      if (in_reset || !rst_n) begin
        check_quiet_in_reset();
      end else begin
        check_outputs();
        update_model();
      end
      drive_inputs();
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "%s: watchdog expired", Name);
    end

    // drain and compare the whole store
    rec <= '0;
    wb  <= '0;
    repeat (2) @(posedge clk);
    final_sweep();

    require("blocks", cover_blocks, 3000);
    require("same block in the first slot after the hazard", cover_repeat_next, 50);
    require("corrected reads", cover_corrected, RAD_HARD ? 50 : 0);
    require("uncorrectable reads", cover_uncorrectable, 50);
    require("errors under ecc_ignore", cover_ignored_errors, 10);
    require("corrected words rewritten", cover_rewrites, RAD_HARD ? 10 : 0);
    require("log entries", cover_logs, 30);
    require("abort blocks", cover_aborts, 100);
    require("poison cleared", cover_poison_cleared, 10);
    require("block in first cycle", cover_first_cycle, 2);
    require("poison copy upsets", cover_upsets, RAD_HARD ? 5 : 0);
    require("poison forced at admission", cover_poison_forced, 5);

    if (errors == 0) begin
      $display("PASS %s", Name);
    end else begin
      $display("FAIL %s (%0d errors)", Name, errors);
    end
    $finish;
  end

  // one copy of a poison bit upset; the vote hides it and reports it
  if (RAD_HARD) begin : g_upset
    always @(negedge clk) begin
      int position;
      // at most one upset in two cycles, so each report has one cause
      if (rst_n && !in_reset && upset_cycle < cycle - 1 && $urandom_range(999) < 3) begin
        position = $urandom_range(MAX_BLOCKS * MAX_BLOCKS - 1);
        u_refstore.u_poison.g_tmr.copy1_q[position] <= !u_refstore.u_poison.g_tmr.copy1_q[position];
        upset_cycle = cycle;
        cover_upsets++;
      end
    end
  end

endmodule

bind pag_refstore pag_refstore_assert u_assert (.*);
