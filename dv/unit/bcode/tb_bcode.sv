// ============================================================================
// tb_bcode.sv : coder and packer unit test with stream decoder
// ============================================================================

module tb_bcode;

  timeunit 1ns; timeprecision 1ps;

  import pag_pkg::*;

  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_bcode";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 2_000_000;
  localparam int PushDelay = 43;  // admission to coder push
  localparam int CreditRecords = 10;  // records granted credit
  localparam int DrainQuiet = 44;  // cycles without admission before drained
  localparam int Lines = 8;
  localparam int BlockValues = 64;
  localparam int LinkDepth = 2048;
  localparam int MaxErrors = 20;

  // stream constants, typed from the specification
  localparam int FrameTag = 'hF5;
  localparam int SliceTag = 'hC;
  localparam int EndTag = 'hE0;
  localparam int ModeIntra = 0;
  localparam int ModeRaw = 1;
  localparam int ModeSkip = 2;
  localparam int ModeLatent = 3;
  localparam int ModeSubst = 4;
  localparam int EscapeRank = 21;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                       clk;
  logic                       rst_n;
  logic        [         2:0] rst_tmr_n;
  rec_t                       seq_core_rec;
  frame_desc_t [NUM_TAGS-1:0] seq_core_desc;
  logic                       bcode_seq_credit;
  logic                       bcode_seq_frame_done;
  logic        [   TAG_W-1:0] bcode_seq_frame_done_tag;
  owe_req_t                   bcode_seq_owe;
  logic                       bcode_seq_drained;
  logic                       bcode_seq_idle;
  logic                       mode_bcode_hdr_valid;
  sym_hdr_t                   mode_bcode_hdr;
  logic                       mode_bcode_line_valid;
  value_line_t                mode_bcode_line;
  ob_wr_t                     bcode_link_wr;
  logic        [   OCC_W-1:0] link_bcode_space;
  bcode_evt_t                 bcode_mon_evt;
  log_req_t                   bcode_mon_log;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  assign rst_tmr_n = {3{rst_n}};

  pag_bcode #(
      .RAD_HARD(RAD_HARD)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_tmr_n               (rst_tmr_n),
      .seq_core_rec            (seq_core_rec),
      .seq_core_desc           (seq_core_desc),
      .bcode_seq_credit        (bcode_seq_credit),
      .bcode_seq_frame_done    (bcode_seq_frame_done),
      .bcode_seq_frame_done_tag(bcode_seq_frame_done_tag),
      .bcode_seq_owe           (bcode_seq_owe),
      .bcode_seq_drained       (bcode_seq_drained),
      .bcode_seq_idle          (bcode_seq_idle),
      .mode_bcode_hdr_valid    (mode_bcode_hdr_valid),
      .mode_bcode_hdr          (mode_bcode_hdr),
      .mode_bcode_line_valid   (mode_bcode_line_valid),
      .mode_bcode_line         (mode_bcode_line),
      .bcode_link_wr           (bcode_link_wr),
      .link_bcode_space        (link_bcode_space),
      .bcode_mon_evt           (bcode_mon_evt),
      .bcode_mon_log           (bcode_mon_log)
  );

  bind pag_bcode pag_bcode_assert u_assert (.*);

  int errors;

  function automatic void fail(input string message);
    errors++;
    $error("%s: %s", Name, message);
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // ==========================================================================
  // Expected content
  // ==========================================================================
  class tb_block;
    int mode;
    int subst;
    int values[BlockValues];  // as pushed, line r value c at 8r + c
  endclass

  class tb_slice;
    int      index;
    bit      missing;
    int      level;
    bit      owed;
    int      bad_rows;
    tb_block blocks                                                         [$];
    bit      gap_checked;  // its words must leave before the next admission
    longint  next_admit;
  endclass

  class tb_frame;
    int          tag;
    frame_desc_t desc;
    int          width;
    int          height;
    bit          truncated;
    bit          aborted;
    bit          norm_flag;
    bit          norm_unmeasured;
    tb_slice     slices     [$];
    longint      done_cycle;
  endclass

  class tb_record;
    sym_hdr_t    hdr;
    bit          block;
    int          gap_slots;
    tb_slice     closes;
    tb_frame     frame;
    tb_slice     slice;
    value_line_t lines     [Lines];
  endclass

  // ==========================================================================
  // Test phases
  // ==========================================================================
  typedef enum int {
    PHASE_RANDOM,
    PHASE_SMALL_LINK,
    PHASE_BACKPRESSURE,
    PHASE_FLUSH,
    PHASE_THROUGHPUT
  } phase_e;

  phase_e             phase;
  int                 bubble_percent;
  int                 drain_per_cycle;
  int                 drain_percent;
  int                 link_depth;

  tb_frame            frames            [       $];  // admitted order, decoded against the stream
  tb_frame            in_flight         [       $];  // not yet retired
  tb_record           records           [       $];  // generated, not yet admitted
  bit                 tag_busy          [NUM_TAGS];
  int                 next_tag;
  longint             cycle;
  int                 phase_slot;
  int                 lost_slots;
  int                 admissions;
  int                 first_admit_cycle;

  // stream collected from the output-buffer port
  bit          [31:0] got_words         [       $];
  bit                 got_hdr_start     [       $];
  longint             got_cycle         [       $];

  // events
  int                 frame_out_events;
  int                 flagged_events;
  int                 missing_events;
  int                 degraded_events;
  int                 tmr_events;
  int                 expected_missing;
  int                 expected_degraded;
  int                 latent_extremes;

  // coder pushes scheduled by admission
  sym_hdr_t           push_hdr_at       [longint];
  value_line_t        push_line_at      [longint];

  // ==========================================================================
  // Frame generation
  // ==========================================================================
  function automatic int gen_value(input int profile);
    int pick;
    pick = int'($urandom_range(99));
    case (profile)
      0: begin
        if (pick < 55) return rand_range(-3, 3);
        if (pick < 80) return rand_range(-20, 20);
        if (pick < 93) return rand_range(-767, 767);
        if (pick < 97) return chance(50) ? 767 : -767;
        return rand_range(-1024, 1023);
      end
      1: return (pick < 85) ? 0 : rand_range(-3, 3);
      2: return rand_range(-3, 3);
      // longest words of an 11-bit value
      default: begin
        if (pick < 40) return -1024;
        if (pick < 80) return 1023;
        return chance(50) ? 767 : -767;
      end
    endcase
  endfunction

  // 31 pairs of 12-bit words and one of 10-bit words, 1,022 bits with the mode
  function automatic int heavy_value(input int position);
    int magnitude;
    if (position < 62) begin
      magnitude = rand_range(32, 62);
      return chance(50) ? magnitude : -magnitude - 1;
    end
    magnitude = rand_range(16, 30);
    return chance(50) ? magnitude : -magnitude - 1;
  endfunction

  function automatic tb_block gen_block(input int mode);
    tb_block block;
    int      profile;
    block       = new();
    block.mode  = mode;
    profile     = chance(5) ? 3 : rand_range(0, 2);
    block.subst = (mode == ModeSubst) ? rand_range(1, 255) : int'($urandom_range(255));
    for (int i = 0; i < BlockValues; i++) begin
      if (phase == PHASE_THROUGHPUT) begin
        block.values[i] = heavy_value(i);
      end else if (mode == ModeLatent && i < 16) begin
        // the longest latent words (-128 and +127) fill a heavy block and a quarter of others
        block.values[i] = (profile == 3 || chance(25)) ? (chance(50) ? -128 : 127) :
            rand_range(-128, 127);
      end else if (mode == ModeSkip || mode == ModeLatent) begin
        // lines the coder must ignore
        block.values[i] = rand_range(-1024, 1023);
      end else begin
        block.values[i] = gen_value(profile);
      end
    end
    return block;
  endfunction

  function automatic int gen_mode(input int style);
    int pick;
    pick = int'($urandom_range(99));
    case (style)
      0: return (pick < 80) ? ModeSkip : ModeRaw;
      1: begin
        if (pick < 30) return ModeSkip;
        if (pick < 55) return ModeRaw;
        if (pick < 75) return ModeIntra;
        if (pick < 88) return ModeLatent;
        return ModeSubst;
      end
      2: return ModeSkip;
      default: return (pick < 50) ? ModeIntra : ModeRaw;
    endcase
  endfunction

  function automatic tb_frame gen_frame(input int tag);
    tb_frame frame;
    tb_slice slice;
    int      style;
    frame                        = new();
    frame.tag                    = tag;
    frame.desc                   = '0;
    frame.desc.hdr.cfg.rc_thresh = (NUM_THRESH * THRESH_W)'({$urandom(), $urandom(), $urandom()});
    frame.desc.hdr.cfg.e         = E_W'($urandom());
    frame.desc.hdr.bank          = 1'($urandom());
    frame.desc.hdr.set_id        = SET_ID_W'($urandom());
    frame.desc.frame_number      = $urandom();
    frame.desc.timestamp         = {16'($urandom()), 32'($urandom())};
    frame.desc.causes            = 4'($urandom());
    if (phase == PHASE_THROUGHPUT) begin
      frame.width  = 32;
      frame.height = rand_range(2, 3);
    end else begin
      frame.width  = chance(15) ? rand_range(20, 32) : rand_range(1, 6);
      frame.height = chance(10) ? rand_range(5, 12) : rand_range(1, 4);
    end
    frame.desc.hdr.cfg.roi_w_blocks = BCOUNT_W'(frame.width);
    frame.desc.hdr.cfg.roi_h_blocks = BCOUNT_W'(frame.height);
    frame.truncated                 = chance(20);
    frame.aborted                   = chance(10);
    // every pair of latent-norm bits that the decision can give
    frame.norm_unmeasured           = chance(40);
    frame.norm_flag                 = !frame.norm_unmeasured && chance(50);

    for (int s = 0; s < frame.height; s++) begin
      slice         = new();
      slice.index   = s;
      slice.missing = (phase != PHASE_THROUGHPUT) && chance(15);
      slice.owed    = chance(30);
      if (slice.missing) begin
        slice.level    = 0;
        slice.bad_rows = 0;
        expected_missing++;
      end else begin
        slice.level    = chance(70) ? 0 : rand_range(1, 7);
        slice.bad_rows = chance(75) ? 0 : rand_range(1, 255);
        style          = (phase == PHASE_THROUGHPUT) ? 3 : rand_range(0, 3);
        for (int b = 0; b < frame.width; b++) begin
          slice.blocks.push_back(gen_block((phase == PHASE_THROUGHPUT) ? ModeRaw : gen_mode(style)
                                 ));
        end
        if (slice.level != 0) expected_degraded++;
      end
      frame.slices.push_back(slice);
    end
    return frame;
  endfunction

  // header fields the coder must ignore get random values
  function automatic sym_hdr_t junk_hdr();
    sym_hdr_t hdr;
    hdr = sym_hdr_t'({$urandom(), $urandom()});
    return hdr;
  endfunction

  function automatic void queue_records(input tb_frame frame);
    tb_record record;
    tb_slice  slice;
    tb_block  block;

    record          = new();
    record.hdr      = junk_hdr();
    record.hdr.kind = REC_FRAME_START;
    record.hdr.tag  = TAG_W'(frame.tag);
    records.push_back(record);

    foreach (frame.slices[s]) begin
      slice = frame.slices[s];
      if (slice.missing) begin
        record          = new();
        record.hdr      = junk_hdr();
        record.hdr.kind = REC_MISSING;
        record.hdr.tag  = TAG_W'(frame.tag);
        record.hdr.brow = BCOORD_W'(slice.index);
        record.hdr.owed = slice.owed;
        record.frame    = frame;
        record.slice    = slice;
        records.push_back(record);
        continue;
      end
      foreach (slice.blocks[b]) begin
        block                  = slice.blocks[b];
        record                 = new();
        record.block           = 1'b1;
        record.frame           = frame;
        record.slice           = slice;
        record.hdr             = junk_hdr();
        record.hdr.kind        = REC_BLOCK;
        record.hdr.mode        = mode_e'(block.mode);
        record.hdr.tag         = TAG_W'(frame.tag);
        record.hdr.brow        = BCOORD_W'(slice.index);
        record.hdr.bcol        = BCOORD_W'(b);
        record.hdr.first       = (b == 0);
        record.hdr.last        = (b == frame.width - 1);
        record.hdr.level       = LEVEL_W'(slice.level);
        record.hdr.owed        = slice.owed;
        record.hdr.bad_rows    = BLK_DIM'(slice.bad_rows);
        record.hdr.subst_lines = BLK_DIM'(block.subst);
        if (record.hdr.last) begin
          record.closes    = slice;
          record.gap_slots = (phase == PHASE_THROUGHPUT) ? 1 : (phase == PHASE_FLUSH) ? 12 : 0;
          slice.gap_checked = (phase == PHASE_FLUSH);
        end
        for (int r = 0; r < Lines; r++) begin
          for (int c = 0; c < LINE_PIX; c++) begin
            record.lines[r][c] = RES_W'(block.values[8*r+c]);
          end
        end
        records.push_back(record);
      end
    end

    record                     = new();
    record.hdr                 = junk_hdr();
    record.hdr.kind            = REC_FRAME_END;
    record.hdr.tag             = TAG_W'(frame.tag);
    record.hdr.truncated       = frame.truncated;
    record.hdr.aborted         = frame.aborted;
    record.hdr.norm_flag       = frame.norm_flag;
    record.hdr.norm_unmeasured = frame.norm_unmeasured;
    records.push_back(record);
  endfunction

  // a new frame takes a free tag once the last one has been admitted
  int frames_to_make;

  function automatic void refill();
    tb_frame frame;
    if (records.size() != 0 || frames_to_make == 0) return;
    for (int probe = 0; probe < NUM_TAGS; probe++) begin
      if (!tag_busy[(next_tag+probe)%NUM_TAGS]) begin
        next_tag                = (next_tag + probe) % NUM_TAGS;
        frame                   = gen_frame(next_tag);
        tag_busy[next_tag]      = 1'b1;
        seq_core_desc[next_tag] = frame.desc;
        frames.push_back(frame);
        in_flight.push_back(frame);
        queue_records(frame);
        next_tag = (next_tag + 1) % NUM_TAGS;
        frames_to_make--;
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Sequencer and mode decision stand-ins
  // ==========================================================================
  int       skip_slots;
  tb_slice  closed_slice;
  bit       stimulus_on;
  bit       admit_hold;  // no admission while set
  bit       admit_forced;  // the next admission ignores credit
  tb_record forced_record;
  longint   forced_push_cycle = -1;

  always @(negedge clk) begin
    tb_record record;
    mode_bcode_hdr_valid  = 1'b0;
    mode_bcode_hdr        = junk_hdr();
    mode_bcode_line_valid = 1'b0;
    mode_bcode_line       = value_line_t'({$urandom(), $urandom(), $urandom()});
    seq_core_rec          = '0;

    if (rst_n) begin
      if (push_hdr_at.exists(cycle)) begin
        mode_bcode_hdr_valid = 1'b1;
        mode_bcode_hdr       = push_hdr_at[cycle];
        push_hdr_at.delete(cycle);
      end
      if (push_line_at.exists(cycle)) begin
        mode_bcode_line_valid = 1'b1;
        mode_bcode_line       = push_line_at[cycle];
        push_line_at.delete(cycle);
      end

      if (stimulus_on && phase_slot == 0) begin
        refill();
        if (records.size() != 0 && !admit_hold) begin
          if (skip_slots != 0) begin
            skip_slots--;
          end else if (bubble_percent != 0 && chance(bubble_percent)) begin
          end else if (!bcode_seq_credit && !admit_forced) begin
            lost_slots++;
          end else begin
            record                                 = records.pop_front();
            if (admit_forced) begin
              admit_forced      = 1'b0;
              forced_record     = record;
              forced_push_cycle = cycle + longint'(PushDelay);
            end
            seq_core_rec.valid                     = 1'b1;
            seq_core_rec.kind                      = record.hdr.kind;
            seq_core_rec.tag                       = record.hdr.tag;
            seq_core_rec.brow                      = record.hdr.brow;
            seq_core_rec.bcol                      = record.hdr.bcol;
            seq_core_rec.first                     = record.hdr.first;
            seq_core_rec.last                      = record.hdr.last;
            push_hdr_at[cycle+longint'(PushDelay)] = record.hdr;
            if (record.block) begin
              for (int r = 0; r < Lines; r++) begin
                push_line_at[cycle+longint'(PushDelay+r)] = record.lines[r];
              end
            end
            if (closed_slice != null) closed_slice.next_admit = cycle;
            skip_slots   = record.gap_slots;
            closed_slice = record.closes;
            if (admissions == 0) first_admit_cycle = int'(cycle);
            admissions++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Output-buffer stand-in and collection
  // ==========================================================================
  // The space register is timed as in the link: a write on the port and a
  // packetizer read in one cycle both show in the space of the next cycle.
  int link_occupancy;
  bit link_stall;
  bit link_hold;
  int full_cycles;
  int low_space_cycles;
  int filling_writes;

  always @(posedge clk or negedge rst_n) begin
    int drained;
    int occupancy_next;
    if (!rst_n) begin
      link_occupancy   <= 0;
      link_bcode_space <= OCC_W'(link_depth);
    end else begin
      if (bcode_link_wr.count != '0 && link_occupancy + int'(bcode_link_wr.count) > link_depth) begin
        fail($sformatf(
             "output buffer overrun: %0d held, %0d written, depth %0d",
             link_occupancy,
             bcode_link_wr.count,
             link_depth
             ));
      end

      // how close the writes come to the buffer end
      if (link_occupancy == link_depth) full_cycles++;
      if (link_depth - link_occupancy inside {[1 : OB_WR_PORTS - 1]}) low_space_cycles++;
      if (bcode_link_wr.count != '0 && link_occupancy + int'(bcode_link_wr.count) == link_depth)
        filling_writes++;

      drained = 0;
      if (!link_stall && !link_hold) begin
        for (int i = 0; i < drain_per_cycle; i++) begin
          if (link_occupancy > drained && chance(drain_percent)) drained++;
        end
      end
      occupancy_next = link_occupancy + int'(bcode_link_wr.count) - drained;
      link_occupancy   <= occupancy_next;
      link_bcode_space <= (occupancy_next < link_depth) ? OCC_W'(link_depth - occupancy_next) : '0;

      for (int port = 0; port < int'(bcode_link_wr.count); port++) begin
        got_words.push_back(bcode_link_wr.word[port]);
        got_hdr_start.push_back(bcode_link_wr.hdr_start[port]);
        got_cycle.push_back(cycle);
      end
      for (int port = int'(bcode_link_wr.count); port < OB_WR_PORTS; port++) begin
        if (bcode_link_wr.hdr_start[port]) fail("header flag on an unwritten port");
      end
      if (bcode_link_wr.count > 3'(OB_WR_PORTS)) fail("write count above four");

      if (bcode_mon_evt.frame_flagged
          != (bcode_seq_frame_done && in_flight.size() != 0 && in_flight[0].norm_flag)) begin
        fail($sformatf("frame_flagged %0d at a frame done of %0d", bcode_mon_evt.frame_flagged,
                       bcode_seq_frame_done));
      end
      if (bcode_mon_evt.frame_flagged) flagged_events++;
      if (bcode_seq_frame_done) begin
        if (in_flight.size() == 0) begin
          fail("frame done with no frame in flight");
        end else if (int'(bcode_seq_frame_done_tag) != in_flight[0].tag) begin
          fail($sformatf(
               "frame done for tag %0d, oldest frame has tag %0d",
               bcode_seq_frame_done_tag,
               in_flight[0].tag
               ));
        end else begin
          in_flight[0].done_cycle = cycle;
          tag_busy[in_flight[0].tag] = 1'b0;
          // a retired descriptor may change at once
          seq_core_desc[in_flight[0].tag] = frame_desc_t'({8{$urandom()}});
          void'(in_flight.pop_front());
        end
      end
      if (bcode_mon_evt.frame_out != bcode_seq_frame_done)
        fail("frame_out differs from frame done");
      if (bcode_mon_evt.frame_out) frame_out_events++;
      if (bcode_mon_evt.missing_slice) missing_events++;
      if (bcode_mon_evt.degraded_slice) degraded_events++;
      if (bcode_mon_evt.tmr_error) tmr_events++;
    end
  end

  // Link held back in long stretches while stall_percent is set, as by a
  // link partner that keeps tready low
  int stall_percent;

  initial begin
    link_stall = 1'b0;
    forever begin
      if (stall_percent != 0 && chance(stall_percent)) begin
        link_stall <= 1'b1;
        repeat (rand_range(20, 600)) @(posedge clk);
      end else begin
        link_stall <= 1'b0;
        repeat (rand_range(1, 150)) @(posedge clk);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_slot <= SLOT_CYCLES - 1;
    end else begin
      phase_slot <= (phase_slot + 1) % SLOT_CYCLES;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Stream reader, written from the specification
  // ==========================================================================
  int read_word;
  int read_bit;
  bit read_overrun;
  bit is_header[int];

  function automatic int read_bits(input int count);
    int value;
    value = 0;
    for (int i = 0; i < count; i++) begin
      if (read_word >= got_words.size()) begin
        if (!read_overrun) fail("stream ended inside a code");
        read_overrun = 1'b1;
        return 0;
      end
      value = (value << 1) | int'(got_words[read_word][31-read_bit]);
      read_bit++;
      if (read_bit == 32) begin
        read_bit = 0;
        read_word++;
      end
    end
    return value;
  endfunction

  // pairs of continuation and information bits
  function automatic int read_ub();
    int pairs;
    int info;
    int more;
    pairs = 0;
    info  = 0;
    do begin
      more  = read_bits(1);
      info  = (info << 1) | read_bits(1);
      pairs = pairs + 1;
    end while (more == 1 && pairs < 16 && !read_overrun);
    if (pairs >= 16) fail("B-Code word longer than 32 bits");
    return ((1 << pairs) | info) - 2;
  endfunction

  function automatic int read_sb();
    int index;
    index = read_ub();
    return (index % 2 == 0) ? index / 2 : -(index + 1) / 2;
  endfunction

  // pair ranks 0 to 49 in rows of ten, rank 21 is the escape
  // verilog_format: off
  int rank_a[50] = '{ 0,  0,  0,  1, -1,  1,  1, -1, -1,  0,
                      0,  2, -2,  1,  1,  2,  2, -2, -2, -1,
                     -1,  0,  0,  0,  3, -3,  2,  2, -2, -2,
                      1,  1,  3,  3, -3, -3, -1, -1,  2,  2,
                      3,  3, -3, -3, -2, -2,  3,  3, -3, -3};
  int rank_b[50] = '{ 0, -1,  1,  0,  0, -1,  1, -1,  1, -2,
                      2,  0,  0, -2,  2, -1,  1, -1,  1, -2,
                      2,  0, -3,  3,  0,  0, -2,  2, -2,  2,
                     -3,  3, -1,  1, -1,  1, -3,  3, -3,  3,
                     -2,  2, -2,  2, -3,  3, -3,  3, -3,  3};
  // verilog_format: on

  function automatic bit pair_range(input int value);
    return value >= -3 && value <= 3;
  endfunction

  function automatic void read_pairs(input tb_block block, input string where);
    int rank;
    int a;
    int b;
    for (int j = 0; j < 32; j++) begin
      rank = read_ub();
      if (rank == EscapeRank) begin
        a = read_sb();
        b = read_sb();
        if (pair_range(a) && pair_range(b))
          fail($sformatf("%s pair %0d escaped though both values are small", where, j));
      end else if (rank >= 0 && rank < 50) begin
        a = rank_a[rank];
        b = rank_b[rank];
      end else begin
        fail($sformatf("%s pair %0d has rank %0d", where, j, rank));
        return;
      end
      if (a != block.values[2*j] || b != block.values[2*j+1]) begin
        fail($sformatf(
             "%s pair %0d is (%0d, %0d), expected (%0d, %0d)",
             where,
             j,
             a,
             b,
             block.values[2*j],
             block.values[2*j+1]
             ));
      end
    end
  endfunction

  function automatic void expect_field(input string what, input int actual, input int expected);
    if (actual != expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  function automatic bit [31:0] read_header_word(input string what, input bit header_start);
    if (read_bit != 0) fail($sformatf("%s does not start on a word boundary", what));
    if (header_start) is_header[read_word] = 1'b1;
    return 32'(read_bits(32));
  endfunction

  function automatic void decode_slice(input tb_frame frame, input tb_slice slice,
                                       input string where);
    bit      [31:0] word;
    int             block;
    int             mode;
    int             run;
    int             last_mode;
    int             width;
    tb_block        expected;

    word = read_header_word({where, " header"}, 1'b1);
    expect_field({where, " tag"}, int'(word[31:28]), SliceTag);
    expect_field({where, " frame number"}, int'(word[27:24]), int'(frame.desc.frame_number[3:0]));
    expect_field({where, " index"}, int'(word[23:19]), slice.index);
    expect_field({where, " level"}, int'(word[18:16]), slice.level);
    expect_field({where, " degraded"}, int'(word[15]), int'(slice.level != 0));
    expect_field({where, " missing"}, int'(word[14]), int'(slice.missing));
    expect_field({where, " owed"}, int'(word[13]), int'(slice.owed));
    expect_field({where, " bad-row flag"}, int'(word[12]), int'(slice.bad_rows != 0));
    expect_field({where, " zero bits"}, int'(word[11:8]), 0);
    expect_field({where, " bad-row mask"}, int'(word[7:0]), slice.bad_rows);
    if (slice.missing) return;

    // a refused block leaves its slice one block short
    width     = slice.blocks.size();
    block     = 0;
    last_mode = -1;
    while (block < width && errors < MaxErrors && !read_overrun) begin
      mode     = read_ub();
      expected = slice.blocks[block];
      if (mode == ModeSkip) begin
        run = read_ub() + 1;
        if (last_mode == ModeSkip) fail($sformatf("%s block %0d: run follows a run", where, block));
        if (block + run > width) begin
          fail($sformatf("%s block %0d: run of %0d passes the slice end", where, block, run));
          return;
        end
        for (int i = block; i < block + run; i++) begin
          if (slice.blocks[i].mode != ModeSkip)
            fail($sformatf("%s block %0d is not SKIP", where, i));
        end
        if (block + run < width && slice.blocks[block+run].mode == ModeSkip) begin
          fail($sformatf("%s block %0d: run of %0d ends early", where, block, run));
        end
        block = block + run;
      end else begin
        if (mode != expected.mode) begin
          fail($sformatf(
               "%s block %0d has mode %0d, expected %0d", where, block, mode, expected.mode));
          return;
        end
        case (mode)
          ModeIntra, ModeRaw: read_pairs(expected, $sformatf("%s block %0d", where, block));
          ModeLatent: begin
            for (int k = 0; k < 16; k++) begin
              expect_field($sformatf("%s block %0d latent %0d", where, block, k), read_sb(),
                           expected.values[k]);
              if (expected.values[k] == -128 || expected.values[k] == 127) latent_extremes++;
            end
          end
          ModeSubst: begin
            expect_field($sformatf("%s block %0d line mask", where, block), read_ub(),
                         expected.subst);
            read_pairs(expected, $sformatf("%s block %0d", where, block));
          end
          default: begin
            fail($sformatf("%s block %0d has mode %0d", where, block, mode));
            return;
          end
        endcase
        block = block + 1;
      end
      last_mode = mode;
    end

    // zero padding to the word boundary
    while (read_bit != 0 && !read_overrun) begin
      if (read_bits(1) != 0) fail($sformatf("%s padding is not zero", where));
    end

    // a finished slice is not held back waiting for the next record
    if (slice.gap_checked && !read_overrun && got_cycle[read_word-1] >= slice.next_admit) begin
      fail($sformatf(
           "%s last word left in cycle %0d, after the next admission in cycle %0d",
           where,
           got_cycle[read_word-1],
           slice.next_admit
           ));
    end
  endfunction

  function automatic void decode_stream();
    bit      [31:0] word;
    tb_frame        frame;
    string          where;
    int             end_word;

    read_word    = 0;
    read_bit     = 0;
    read_overrun = 1'b0;
    is_header.delete();
    foreach (frames[f]) begin
      if (errors >= MaxErrors || read_overrun) break;
      frame = frames[f];
      where = $sformatf("frame %0d", f);

      word  = read_header_word({where, " header word 0"}, 1'b1);
      expect_field({where, " tag"}, int'(word[31:24]), FrameTag);
      expect_field({where, " set ID"}, int'(word[23:16]), int'(frame.desc.hdr.set_id));
      expect_field({where, " E"}, int'(word[15:14]), int'(frame.desc.hdr.cfg.e));
      expect_field({where, " zero bits 13:12"}, int'(word[13:12]), 0);
      expect_field({where, " causes"}, int'(word[11:8]), int'({
                   frame.desc.causes.gap,
                   frame.desc.causes.roi_change,
                   frame.desc.causes.restart,
                   frame.desc.causes.reset
                   }));
      expect_field({where, " zero bits 7:0"}, int'(word[7:0]), 0);
      word = read_header_word({where, " header word 1"}, 1'b0);
      expect_field({where, " frame number"}, int'(word), int'(frame.desc.frame_number));
      word = read_header_word({where, " header word 2"}, 1'b0);
      expect_field({where, " timestamp 47:16"}, int'(word), int'(frame.desc.timestamp[47:16]));
      word = read_header_word({where, " header word 3"}, 1'b0);
      expect_field({where, " timestamp 15:0"}, int'(word[31:16]), int'(frame.desc.timestamp[15:0]));
      expect_field({where, " width"}, int'(word[15:10]), frame.width);
      expect_field({where, " height"}, int'(word[9:4]), frame.height);
      expect_field({where, " zero bits 3:0"}, int'(word[3:0]), 0);

      // slice count and width come from the stream's own header
      for (int s = 0; s < int'(word[9:4]) && s < frame.slices.size(); s++) begin
        decode_slice(frame, frame.slices[s], $sformatf("%s slice %0d", where, s));
        if (errors >= MaxErrors || read_overrun) break;
      end

      end_word = read_word;
      word = read_header_word({where, " end word"}, 1'b0);
      expect_field({where, " end tag"}, int'(word[31:24]), EndTag);
      expect_field({where, " end zero bits"}, int'(word[23:20]), 0);
      expect_field({where, " not measured"}, int'(word[19]), int'(frame.norm_unmeasured));
      expect_field({where, " latent-norm flag"}, int'(word[18]), int'(frame.norm_flag));
      expect_field({where, " aborted"}, int'(word[17]), int'(frame.aborted));
      expect_field({where, " truncated"}, int'(word[16]), int'(frame.truncated));
      expect_field({where, " end frame number"}, int'(word[15:0]),
                   int'(frame.desc.frame_number[15:0]));
      if (!read_overrun && got_cycle[end_word] >= frame.done_cycle) begin
        fail($sformatf(
             "%s retired in cycle %0d, before its end word left in cycle %0d",
             where,
             frame.done_cycle,
             got_cycle[end_word]
             ));
      end
    end

    if (errors < MaxErrors && read_word != got_words.size()) begin
      fail($sformatf("%0d words after the last frame", got_words.size() - read_word));
    end
    foreach (got_hdr_start[i]) begin
      if (got_hdr_start[i] != is_header.exists(i)) begin
        fail($sformatf("word %0d header flag is %0d", i, got_hdr_start[i]));
        if (errors >= MaxErrors) break;
      end
    end
  endfunction

  // ==========================================================================
  // Upsets
  // ==========================================================================
  // RAD_HARD builds only: single copies of the triplicated registers and
  // single bits of the line SRAM, none of which may change the stream
  int         upsets;
  int         upsets_wanted;

  // forced values must be static
  logic [4:0] upset_credit;
  logic [9:0] upset_pointers;
  logic [7:0] upset_end;
  logic       upset_bit;

  // one copy of a queued end record's header, by slot
  localparam int HdrW = $bits(sym_hdr_t);
  localparam int KindW = $bits(rec_kind_e);
  int   hdr_upset_slot;
  int   hdr_upset_copy;
  int   hdr_upset_bit;
  int   end_hdr_upsets;
  int   parity_flips;
  int   parity_wanted;
  event hdr_upset_now;

  // corrected line reads, seen in the cycle after the read
  int         lines_corrected;
  bit         line_read_q;
  bit         fifo_errors_on;  // the coder FIFO error phase injects these

  always @(posedge clk) begin
    if (line_read_q && dut.fifo_line_corrected) lines_corrected++;
    if (line_read_q && dut.fifo_line_uncorrectable && !fifo_errors_on)
      fail("uncorrectable line read");
    line_read_q <= dut.walk_fifo_read;
  end

  if (RAD_HARD) begin : g_upsets
    initial begin
      int kind;
      int address;
      int position;
      forever begin
        repeat (rand_range(20, 400)) @(posedge clk);
        if (upsets < upsets_wanted) begin
          kind = rand_range(0, 4);
          // the line SRAM is hit just after a line is written, before its read
          if (kind == 3) begin
            while (!mode_bcode_line_valid) @(posedge clk);
            address = int'(dut.u_fifo.line_write_addr);
          end
          // the kind field of an end record that waits in the FIFO
          if (kind == 4) begin
            hdr_upset_slot = -1;
            while (hdr_upset_slot < 0) begin
              @(posedge clk);
              #1;
              hdr_upset_slot = queued_end_slot();
            end
          end
          #1;
          case (kind)
            0: begin
              upset_credit = dut.u_fifo.u_credit_reg.g_tmr.copy1_q ^ 5'(1 << rand_range(0, 4));
              force dut.u_fifo.u_credit_reg.g_tmr.copy1_q = upset_credit;
              #1 release dut.u_fifo.u_credit_reg.g_tmr.copy1_q;
            end
            1: begin
              upset_pointers = dut.u_fifo.u_ptr_reg.g_tmr.copy2_q ^ 10'(1 << rand_range(0, 9));
              force dut.u_fifo.u_ptr_reg.g_tmr.copy2_q = upset_pointers;
              #1 release dut.u_fifo.u_ptr_reg.g_tmr.copy2_q;
            end
            2: begin
              upset_end = dut.u_pack.u_end_reg.g_tmr.copy0_q ^ 8'(1 << rand_range(0, 7));
              force dut.u_pack.u_end_reg.g_tmr.copy0_q = upset_end;
              #1 release dut.u_pack.u_end_reg.g_tmr.copy0_q;
            end
            4: begin
              hdr_upset_copy = rand_range(0, 2);
              hdr_upset_bit  = HdrW - KindW + rand_range(0, KindW - 1);
              ->hdr_upset_now;
              #1;
              end_hdr_upsets++;
            end
            default: begin
              position = rand_range(0, 95);
              upset_bit = !dut.u_fifo.u_line_ram.mem[address][position];
              dut.u_fifo.u_line_ram.mem[address][position] = upset_bit;
            end
          endcase
          upsets++;
        end
      end
    end
  end

  // slot of an end record pushed and not yet popped, or -1
  function automatic int queued_end_slot();
    int read_slot;
    int used;
    int slot;
    read_slot = int'(dut.u_fifo.read_ptr_q) % CODER_SLOTS;
    used      = int'(dut.fifo_used);
    for (int i = 0; i < used; i++) begin
      slot = (read_slot + i) % CODER_SLOTS;
      if (dut.u_fifo.hdr_slot_q[slot].kind == REC_FRAME_END) return slot;
    end
    return -1;
  endfunction

  if (RAD_HARD) begin : g_hdr_upsets
    for (genvar slot = 0; slot < CODER_SLOTS; slot++) begin : g_slot
      logic [HdrW-1:0] upset_hdr;
      always @(hdr_upset_now) begin
        if (hdr_upset_slot == slot) begin
          case (hdr_upset_copy)
            0: begin
              upset_hdr = dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy0_q ^ (HdrW'(1) << hdr_upset_bit);
              force dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy0_q = upset_hdr;
              #1 release dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy0_q;
            end
            1: begin
              upset_hdr = dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy1_q ^ (HdrW'(1) << hdr_upset_bit);
              force dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy1_q = upset_hdr;
              #1 release dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy1_q;
            end
            default: begin
              upset_hdr = dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy2_q ^ (HdrW'(1) << hdr_upset_bit);
              force dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy2_q = upset_hdr;
              #1 release dut.u_fifo.g_hdr[slot].u_hdr_reg.g_tmr.copy2_q;
            end
          endcase
        end
      end
    end
  end

  // RAD_HARD=0 builds only: a parity flip in the header slot that the next
  // push writes is reported once and leaves the stream unchanged. A slot is
  // hit again only after a push, so that no flip undoes an earlier one.
  if (!RAD_HARD) begin : g_hdr_parity
    for (genvar slot = 0; slot < CODER_SLOTS; slot++) begin : g_slot
      logic [HdrW-1:0] upset_hdr;
      always @(hdr_upset_now) begin
        if (hdr_upset_slot == slot) begin
          upset_hdr = dut.u_fifo.g_hdr[slot].u_hdr_reg.g_parity.copy0_q ^ (HdrW'(1) << hdr_upset_bit);
          force dut.u_fifo.g_hdr[slot].u_hdr_reg.g_parity.copy0_q = upset_hdr;
          #1 release dut.u_fifo.g_hdr[slot].u_hdr_reg.g_parity.copy0_q;
        end
      end
    end

    initial begin
      int last_write;
      last_write = -1;
      forever begin
        repeat (rand_range(20, 400)) @(posedge clk);
        #1;
        if (parity_flips < parity_wanted && rst_n && dut.fifo_used < CreditRecords &&
            int'(dut.u_fifo.write_ptr_q) != last_write) begin
          last_write     = int'(dut.u_fifo.write_ptr_q);
          hdr_upset_slot = last_write % CODER_SLOTS;
          hdr_upset_bit  = rand_range(0, HdrW - 1);
          ->hdr_upset_now;
          parity_flips++;
        end
      end
    end
  end

  // ==========================================================================
  // Coder FIFO read errors
  // ==========================================================================
  // Words of the line SRAM are hit right after they are written. One flip is
  // corrected in RAD_HARD builds. Two flips, or one flip of a parity word, are
  // not, and each value of the line is coded as read but clamped to its
  // mode's range (-767 to +767, or -128 to +127 for LATENT). One error in
  // four is placed on a sign bit, so that clamping is reached in every run.
  // Lines the coder never reads (SKIP
  // blocks, LATENT lines 2 to 7) raise nothing. A block with uncorrectable
  // lines is reported once, two cycles after its last value line is read,
  // with the log code 0x0D and the same row owed to the sequencer.
  localparam int FifoDataW = LINE_PIX * RES_W;
  localparam int FifoStoreW = FifoDataW + (RAD_HARD ? 8 : 1);
  localparam int CodeFifoUncorrectable = 'h0D;

  class tb_fifo_report;
    tb_block block;
    int      brow;
    int      bcol;
    int      lines;
  endclass

  int            fifo_percent;
  int            fifo_expect_corrected;
  int            fifo_expect_uncorrectable;
  int            fifo_hits_unread;
  int            fifo_got_corrected;
  int            fifo_got_uncorrectable;
  int            fifo_got_reports;
  int            fifo_multi_line_reports;
  int            fifo_latent_hits;
  int            fifo_clamped;
  tb_fifo_report fifo_reports[$];

  function automatic int fifo_bound(input int value, input bit latent);
    int low;
    int high;
    low  = latent ? -128 : -767;
    high = latent ? 127 : 767;
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic tb_block fifo_block(input sym_hdr_t hdr);
    foreach (in_flight[f]) begin
      if (in_flight[f].tag == int'(hdr.tag)) return in_flight[f].slices[hdr.brow].blocks[hdr.bcol];
    end
    return null;
  endfunction

  task automatic fifo_hit(input int address, input sym_hdr_t hdr, input int line);
    tb_block                   block;
    tb_fifo_report             report;
    logic     [FifoStoreW-1:0] word;
    int                        first;
    int                        second;
    bit                        double;
    bit                        read;
    int                        stored;

    block = fifo_block(hdr);
    if (block == null) begin
      fail($sformatf("no frame in flight for a line of tag %0d", hdr.tag));
      return;
    end
    read = (block.mode inside {ModeIntra, ModeRaw, ModeSubst}) ||
           (block.mode == ModeLatent && line < 2);

    word   = dut.u_fifo.u_line_ram.mem[address];
    first  = rand_range(0, FifoStoreW - 1);
    if (chance(25)) first = RES_W * rand_range(0, LINE_PIX - 1) + RES_W - 1;
    double = !RAD_HARD || chance(60);
    word[first] = !word[first];
    if (RAD_HARD && double) begin
      do second = rand_range(0, FifoStoreW - 1); while (second == first);
      word[second] = !word[second];
    end
    dut.u_fifo.u_line_ram.mem[address] = word;

    if (!read) begin
      fifo_hits_unread++;
      return;
    end
    if (RAD_HARD && !double) begin
      fifo_expect_corrected++;
      return;
    end
    fifo_expect_uncorrectable++;
    if (block.mode == ModeLatent) fifo_latent_hits++;
    for (int c = 0; c < LINE_PIX; c++) begin
      stored = int'($signed(word[RES_W*c+:RES_W]));
      block.values[8*line+c] = fifo_bound(stored, block.mode == ModeLatent);
      if (block.values[8*line+c] != stored) fifo_clamped++;
    end
    if (fifo_reports.size() != 0 && fifo_reports[$].block == block) begin
      fifo_reports[$].lines |= 1 << line;
      return;
    end
    report       = new();
    report.block = block;
    report.brow  = int'(hdr.brow);
    report.bcol  = int'(hdr.bcol);
    report.lines = 1 << line;
    fifo_reports.push_back(report);
  endtask

  // The write address and the line's block are taken before the edge that
  // writes the word, the flip after it
  initial begin
    sym_hdr_t hdr;
    int       line;
    int       address;
    forever begin
      @(negedge clk);
      #1;
      if (rst_n && mode_bcode_line_valid) begin
        if (mode_bcode_hdr_valid) begin
          hdr  = mode_bcode_hdr;
          line = 0;
        end else begin
          line++;
        end
        address = int'(dut.u_fifo.line_write_addr);
        if (fifo_errors_on && chance(fifo_percent)) begin
          @(posedge clk);
          #1;
          fifo_hit(address, hdr, line);
        end
      end
    end
  end

  // Events and reports as they leave the coder
  bit       [1:0] fifo_final_read;
  int             refusals;
  int             refusal_reports;
  sym_hdr_t       refusal_hdr;

  always @(posedge clk) begin
    tb_fifo_report report;
    int            detail;
    if (!rst_n) begin
      fifo_final_read = '0;
    end else begin
      if (bcode_mon_evt.cf_corrected) fifo_got_corrected++;
      if (bcode_mon_evt.cf_uncorrectable) fifo_got_uncorrectable++;
      if (bcode_mon_evt.cf_corrected && bcode_mon_evt.cf_uncorrectable)
        fail("coder FIFO word both corrected and uncorrectable");
      if (bcode_seq_owe.valid != bcode_mon_log.valid) begin
        fail($sformatf("owed row %b and log request %b apart", bcode_seq_owe.valid,
                       bcode_mon_log.valid));
      end
      if (forced_push_cycle >= 0 && cycle == forced_push_cycle) begin
        if (dut.fifo_refused !== 1'b1) fail("record pushed into a full coder FIFO not refused");
      end else if (dut.fifo_refused === 1'b1) begin
        fail("coder FIFO refused a record that was admitted with credit");
      end
      if (dut.fifo_refused === 1'b1) begin
        refusals++;
        refusal_hdr = mode_bcode_hdr;
      end
      if (forced_push_cycle >= 0 && cycle == forced_push_cycle + 2) begin
        if (!bcode_mon_log.valid) begin
          fail("refused record not reported two cycles after its push");
        end else begin
          refusal_reports++;
          detail = int'(bcode_mon_log.detail);
          expect_field("refusal log code", int'(bcode_mon_log.code), CodeFifoUncorrectable);
          expect_field("refusal owed row", int'(bcode_seq_owe.brow), int'(refusal_hdr.brow));
          expect_field("refusal log detail", detail,
                       (int'(refusal_hdr.bcol) << 5) | int'(refusal_hdr.brow));
        end
      end else if (bcode_mon_log.valid) begin
        fifo_got_reports++;
        detail = int'(bcode_mon_log.detail);
        if (!fifo_errors_on) fail("coder FIFO report with no error injected");
        if (!fifo_final_read[1])
          fail("coder FIFO report not two cycles after a block's last line was read");
        expect_field("coder FIFO log code", int'(bcode_mon_log.code), CodeFifoUncorrectable);
        expect_field("coder FIFO owed row", int'(bcode_seq_owe.brow), detail & 'h1F);
        if (fifo_reports.size() == 0) begin
          fail($sformatf("coder FIFO report 0x%06h not expected", detail));
        end else begin
          report = fifo_reports.pop_front();
          if (report.lines != (report.lines & -report.lines)) fifo_multi_line_reports++;
          expect_field("coder FIFO report detail", detail,
                       (report.lines << 10) | (report.bcol << 5) | report.brow);
        end
      end
      fifo_final_read = {fifo_final_read[0], dut.walk_fifo_read && dut.walk_fifo_pop};
    end
  end

  // Drained two cycles after the last pop and the last line read, and one
  // cycle after DrainQuiet cycles without admission, so that no report is
  // left to come while it is high
  int       drain_outstanding;
  bit [1:0] drain_expect;
  int       drain_settle;
  longint   drain_cycle;
  longint   last_admit_cycle;
  longint   last_report_cycle;
  int       drained_cycles;
  int       drained_after_report;
  int       ends_admitted;
  int       ends_done;
  int       idle_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_outstanding = 0;
      drain_expect      = '0;
      drain_settle      = 2;
      drain_cycle       = 0;
      last_admit_cycle  = -1000;
      ends_admitted     = 0;
      ends_done         = 0;
    end else begin
      // idle only once every frame end admitted has been reported
      if (bcode_seq_idle === 1'b1) begin
        idle_cycles++;
        if (ends_admitted != ends_done)
          fail($sformatf("idle with %0d frame ends to report", ends_admitted - ends_done));
      end
      if (seq_core_rec.valid && seq_core_rec.kind == REC_FRAME_END) ends_admitted++;
      if (bcode_seq_frame_done) ends_done++;

      drain_cycle++;
      if (seq_core_rec.valid) last_admit_cycle = drain_cycle;
      if (drain_settle != 0) begin
        drain_settle--;
      end else if (bcode_seq_drained !== drain_expect[1]) begin
        fail($sformatf("drained %b, expected %b", bcode_seq_drained, drain_expect[1]));
      end
      if (bcode_seq_drained) begin
        drained_cycles++;
        if (fifo_reports.size() != 0 || bcode_seq_owe.valid)
          fail("drained while a coder FIFO report is still to come");
        if (last_report_cycle > 0 && cycle - last_report_cycle <= SLOT_CYCLES)
          drained_after_report++;
      end
      if (bcode_seq_owe.valid) last_report_cycle = cycle;
      drain_outstanding += int'(seq_core_rec.valid) - int'(dut.walk_fifo_pop)
          - int'(dut.fifo_refused === 1'b1);
      drain_expect = {
        drain_expect[0] && (drain_cycle - last_admit_cycle > DrainQuiet),
        drain_outstanding == 0 && !dut.walk_fifo_read
      };
    end
  end

  task automatic run_fifo_errors();
    clear_model();
    fifo_expect_corrected     = 0;
    fifo_expect_uncorrectable = 0;
    fifo_hits_unread          = 0;
    fifo_got_corrected        = 0;
    fifo_got_uncorrectable    = 0;
    fifo_got_reports          = 0;
    fifo_multi_line_reports   = 0;
    fifo_latent_hits          = 0;
    fifo_clamped              = 0;
    fifo_reports.delete();
    drained_after_report = 0;
    phase           = PHASE_RANDOM;
    bubble_percent  = 20;
    drain_per_cycle = 1;
    drain_percent   = 90;
    link_depth      = LinkDepth;
    fifo_percent    = 6;
    fifo_errors_on  = 1'b1;
    run_frames(100, 400_000);
    // sparse records, so that the coder drains right after a report
    bubble_percent = 90;
    run_frames(20, 400_000);
    bubble_percent = 20;
    fifo_errors_on = 1'b0;
    check_epoch("coder FIFO errors");
    expect_field("corrected coder FIFO words", fifo_got_corrected, fifo_expect_corrected);
    expect_field("uncorrectable coder FIFO words", fifo_got_uncorrectable,
                 fifo_expect_uncorrectable);
    expect_field("coder FIFO reports left over", fifo_reports.size(), 0);
    $display("%s: coder FIFO: %0d corrected, %0d uncorrectable, %0d reports (%0d with several lines, %0d LATENT lines), %0d values clamped, %0d hits on unread lines",
             Name, fifo_got_corrected, fifo_got_uncorrectable, fifo_got_reports,
             fifo_multi_line_reports, fifo_latent_hits, fifo_clamped, fifo_hits_unread);
    if (fifo_got_reports < 10 || fifo_multi_line_reports == 0 || fifo_latent_hits == 0 ||
        fifo_clamped == 0 || fifo_hits_unread == 0 || (RAD_HARD && fifo_got_corrected == 0)) begin
      fail("coder FIFO error cases not all reached");
    end
    $display("%s: drained in %0d cycles, %0d of them within a slot of a report", Name,
             drained_cycles, drained_after_report);
    if (drained_after_report == 0) fail("never drained within a slot of a report");
    $display("%s: idle in %0d cycles", Name, idle_cycles);
    if (idle_cycles == 0) fail("never idle");
  endtask

  // Credit count one too high in every copy, as a transient in its
  // next-state logic or in the voter of its output leaves it. The drained
  // flag must still rise once the records stop, and the count must equal
  // the records admitted and not popped once the pipeline is empty.
  event       wrong_count_now;
  logic [4:0] wrong_count;

  if (RAD_HARD) begin : g_wrong_count
    always @(wrong_count_now) begin
      force dut.u_fifo.u_credit_reg.g_tmr.copy0_q = wrong_count;
      force dut.u_fifo.u_credit_reg.g_tmr.copy1_q = wrong_count;
      force dut.u_fifo.u_credit_reg.g_tmr.copy2_q = wrong_count;
      #1;
      release dut.u_fifo.u_credit_reg.g_tmr.copy0_q;
      release dut.u_fifo.u_credit_reg.g_tmr.copy1_q;
      release dut.u_fifo.u_credit_reg.g_tmr.copy2_q;
    end
  end

  task automatic run_wrong_count();
    int     deposits;
    int     waited;
    int     count;
    longint deposit_cycle;
    deposits = 0;
    phase          = PHASE_RANDOM;
    bubble_percent = 20;
    repeat (5) begin
      frames_to_make = 20;
      stimulus_on    = 1'b1;
      waited         = 0;
      // between two admissions, with a credit to spare
      do begin
        @(posedge clk);
        #2;
        waited++;
        count = int'(dut.u_fifo.outstanding_q);
      end while ((count == 0 || count >= CreditRecords - 1 || seq_core_rec.valid) && waited < 10_000);
      if (waited >= 10_000) begin
        fail("no cycle found for the credit count deposit");
        break;
      end
      wrong_count = {4'(count + 1), 1'b1};
      ->wrong_count_now;
      #2;
      deposit_cycle = drain_cycle;
      deposits++;
      // records stop after this frame, and the coder must drain
      stimulus_on = 1'b0;
      waited = 0;
      while (!bcode_seq_drained && waited < 4_000) begin
        @(posedge clk);
        waited++;
      end
      if (!bcode_seq_drained) begin
        fail($sformatf("not drained %0d cycles after a credit count one too high", waited));
      end else begin
        if (int'(dut.u_fifo.outstanding_q) != drain_outstanding)
          fail($sformatf("credit count %0d once drained, %0d records outstanding",
                         dut.u_fifo.outstanding_q, drain_outstanding));
        $display("%s: credit count %0d deposited as %0d, drained %0d cycles later", Name, count,
                 count + 1, drain_cycle - deposit_cycle);
      end
      run_frames(frames_to_make, 400_000);
    end
    check_epoch("credit count one too high");
    if (deposits != 5) fail($sformatf("%0d of 5 credit count deposits made", deposits));
  endtask

  // ==========================================================================
  // Refused records
  // ==========================================================================
  // With the link held the coder FIFO fills, and credit must close with
  // exactly ten records held. The link then lets one record go at a time
  // until the next record is of the wanted kind, which is admitted on a
  // forced credit, as a transient in the credit output would. It meets ten
  // held records and must be refused and reported with an empty line mask,
  // two cycles after its push. The stream lacks it. A refused last block
  // leaves the newest queued block of its slice to end the slice.
  typedef enum int {
    REFUSE_MIDDLE,
    REFUSE_LAST,
    REFUSE_MISSING,
    REFUSE_POINTS
  } refuse_point_e;

  localparam int RefuseSettle = 32;
  localparam int RefuseSteps = 3000;

  function automatic bit refuse_target(input refuse_point_e point);
    sym_hdr_t hdr;
    if (records.size() == 0) return 1'b0;
    hdr = records[0].hdr;
    case (point)
      REFUSE_MIDDLE:  return hdr.kind == REC_BLOCK && !hdr.first && !hdr.last;
      REFUSE_LAST:    return hdr.kind == REC_BLOCK && !hdr.first && hdr.last;
      REFUSE_MISSING: return hdr.kind == REC_MISSING;
      default:        return 1'b0;
    endcase
  endfunction

  // Admissions go on until credit closes or no record is left, every
  // admitted record has been pushed and the walker has not moved for a while
  task automatic refuse_settle(output bit settled);
    int waited;
    int still;
    int read_ptr;
    admit_hold = 1'b0;
    waited     = 0;
    still      = 0;
    read_ptr   = -1;
    while (still < RefuseSettle && waited < 20_000) begin
      @(posedge clk);
      #1;
      waited++;
      if (int'(dut.u_fifo.read_ptr_q) == read_ptr && push_hdr_at.size() == 0
          && push_line_at.size() == 0 && (records.size() == 0 || !bcode_seq_credit)) begin
        still++;
      end else begin
        still = 0;
      end
      read_ptr = int'(dut.u_fifo.read_ptr_q);
    end
    admit_hold = 1'b1;
    settled    = (still >= RefuseSettle);
    if (!settled) fail("coder did not settle with the link held");
  endtask

  task automatic run_refusal(input refuse_point_e point);
    string    label;
    bit       settled;
    bit       found;
    int       steps;
    int       full_checks;
    tb_record record;

    label = point.name();
    clear_model();
    refusals               = 0;
    refusal_reports        = 0;
    fifo_got_uncorrectable = 0;
    phase                  = PHASE_RANDOM;
    bubble_percent         = 0;
    drain_per_cycle        = 1;
    drain_percent          = 90;
    link_depth             = 64;
    link_hold              = 1'b1;
    frames_to_make         = 40;
    stimulus_on            = 1'b1;

    found                  = 1'b0;
    full_checks            = 0;
    for (steps = 0; steps < RefuseSteps && errors < MaxErrors; steps++) begin
      refuse_settle(settled);
      if (!settled) break;
      if (!bcode_seq_credit) begin
        full_checks++;
        expect_field({label, ": records held when credit closed"}, int'(dut.fifo_used),
                     CreditRecords);
      end
      if (!bcode_seq_credit && refuse_target(point)) begin
        found = 1'b1;
        break;
      end
      // the link takes a few words
      link_hold = 1'b0;
      repeat (8) @(posedge clk);
      #1;
      link_hold = 1'b1;
    end
    if (!found) begin
      fail($sformatf("%s: no record of the kind met a full coder FIFO in %0d steps", label, steps));
    end else begin
      // The forced credit breaks the handshake checks, which stay off until
      // the coder has emptied. The write side checks stay on.
      $assertoff(0, dut.u_assert.a_admit_with_credit);
      $assertoff(0, dut.u_assert.a_fifo_no_overflow);
      $assertoff(0, dut.u_assert.a_outstanding_bound);
      record = records[0];
      admit_forced = 1'b1;
      admit_hold = 1'b0;
      while (admit_forced) @(posedge clk);
      admit_hold = 1'b1;

      // the stream lacks the refused record
      if (record.hdr.kind == REC_BLOCK) begin
        foreach (record.slice.blocks[b]) begin
          if (b == int'(record.hdr.bcol)) begin
            record.slice.blocks.delete(b);
            break;
          end
        end
      end else begin
        foreach (record.frame.slices[i]) begin
          if (record.frame.slices[i] == record.slice) begin
            record.frame.slices.delete(i);
            break;
          end
        end
        expected_missing--;
      end

      while (cycle <= forced_push_cycle + 3) @(posedge clk);
      #1;
    end

    link_hold  = 1'b0;
    admit_hold = 1'b0;
    run_frames(1, 400_000);
    link_depth = LinkDepth;
    check_epoch({"refused ", label});
    expect_field({label, ": records refused"}, refusals, found ? 1 : 0);
    expect_field({label, ": refusal reports"}, refusal_reports, found ? 1 : 0);
    expect_field({label, ": CF_UNCORRECTABLE events"}, fifo_got_uncorrectable, found ? 1 : 0);
    $display("%s: refused %s after %0d steps, %0d checks of the held count at closed credit", Name,
             label, steps, full_checks);
    if (full_checks == 0) fail($sformatf("%s: credit never closed", label));
    forced_push_cycle = -1;
    $asserton(0, dut.u_assert.a_admit_with_credit);
    $asserton(0, dut.u_assert.a_fifo_no_overflow);
    $asserton(0, dut.u_assert.a_outstanding_bound);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic run_frames(input int count, input int timeout);
    int waited;
    frames_to_make = count;
    stimulus_on    = 1'b1;
    waited         = 0;
    while ((frames_to_make != 0 || records.size() != 0 || in_flight.size() != 0) && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= timeout)
      fail($sformatf("%0d frames still in flight after %0d cycles", in_flight.size(), timeout));
    stimulus_on = 1'b0;
    repeat (50) @(posedge clk);
  endtask

  task automatic clear_model();
    frames.delete();
    in_flight.delete();
    records.delete();
    push_hdr_at.delete();
    push_line_at.delete();
    got_words.delete();
    got_hdr_start.delete();
    got_cycle.delete();
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    frames_to_make    = 0;
    skip_slots        = 0;
    closed_slice      = null;
    frame_out_events  = 0;
    flagged_events    = 0;
    missing_events    = 0;
    degraded_events   = 0;
    expected_missing  = 0;
    expected_degraded = 0;
    lost_slots        = 0;
    admissions        = 0;
    forced_push_cycle = -1;
  endtask

  task automatic check_epoch(input string label);
    decode_stream();
    expect_field({label, " frame_out events"}, frame_out_events, frames.size());
    begin
      int flagged;
      flagged = 0;
      foreach (frames[f]) flagged += int'(frames[f].norm_flag);
      expect_field({label, " frame_flagged events"}, flagged_events, flagged);
    end
    expect_field({label, " missing_slice events"}, missing_events, expected_missing);
    expect_field({label, " degraded_slice events"}, degraded_events, expected_degraded);
    $display("%s: %s: %0d frames (%0d flagged), %0d words, %0d slots lost to credit", Name, label,
             frames.size(), flagged_events, got_words.size(), lost_slots);
  endtask

  initial begin
    errors          = 0;
    rst_n           = 1'b0;
    cycle           = 0;
    stimulus_on     = 1'b0;
    next_tag        = 0;
    upsets          = 0;
    end_hdr_upsets  = 0;
    parity_flips    = 0;
    parity_wanted   = 0;
    latent_extremes = 0;
    upsets_wanted   = 0;
    fifo_errors_on  = 1'b0;
    admit_hold      = 1'b0;
    admit_forced    = 1'b0;
    link_hold       = 1'b0;
    refusals        = 0;
    refusal_reports = 0;
    lines_corrected = 0;
    tmr_events      = 0;
    phase           = PHASE_RANDOM;
    bubble_percent  = 20;
    drain_per_cycle = 1;
    drain_percent   = 90;
    link_depth      = LinkDepth;
    stall_percent   = 0;
    seq_core_desc   = '0;
    clear_model();

    // in reset
    repeat (4) @(posedge clk);
    #1;
    if (bcode_seq_credit) fail("credit high in reset");
    if (bcode_link_wr.count != '0) fail("write in reset");

    // traffic, then reset in the middle of it
    @(negedge clk);
    rst_n = 1'b1;
    frames_to_make = 1000;
    stimulus_on    = 1'b1;
    drain_percent  = 40;
    repeat (3000) @(posedge clk);
    #3;
    rst_n = 1'b0;
    stimulus_on = 1'b0;
    #1;
    if (bcode_seq_credit) fail("credit high after reset asserted");
    if (bcode_link_wr.count != '0 || bcode_seq_frame_done)
      fail("outputs active after reset asserted");
    repeat (3) @(posedge clk);
    clear_model();
    for (int t = 0; t < NUM_TAGS; t++) seq_core_desc[t] = '0;

    // first admission in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    drain_percent = 90;
    bubble_percent = 0;
    frames_to_make = 1;
    refill();
    stimulus_on = 1'b1;
    @(posedge clk);
    @(negedge clk);
    #1;
    if (admissions != 1) fail("no admission in the first cycle after reset");
    bubble_percent = 20;

    // random traffic with random link space
    phase = PHASE_RANDOM;
    run_frames(150, 400_000);
    phase         = PHASE_SMALL_LINK;
    link_depth    = 24;
    drain_percent = 30;
    run_frames(40, 400_000);
    link_depth    = 6;
    drain_percent = 70;
    run_frames(20, 400_000);

    // long stalls with the space at or near zero, then one read a cycle
    phase            = PHASE_BACKPRESSURE;
    stall_percent    = 50;
    drain_percent    = 85;
    full_cycles      = 0;
    low_space_cycles = 0;
    filling_writes   = 0;
    link_depth       = 64;
    run_frames(30, 400_000);
    link_depth = 13;
    run_frames(30, 400_000);
    stall_percent = 0;
    while (link_stall) @(posedge clk);
    $display("%s: backpressure: %0d cycles full, %0d nearly full, %0d writes into the last word",
             Name, full_cycles, low_space_cycles, filling_writes);
    if (full_cycles == 0 || low_space_cycles == 0 || filling_writes == 0)
      fail("backpressure did not bring the space to zero");
    link_depth      = LinkDepth;
    phase           = PHASE_FLUSH;
    drain_per_cycle = 4;
    drain_percent   = 100;
    run_frames(20, 400_000);
    drain_per_cycle = 1;
    drain_percent   = 90;
    if (RAD_HARD) begin
      phase         = PHASE_RANDOM;
      upsets_wanted = 40;
      run_frames(80, 400_000);
      if (upsets != upsets_wanted)
        fail($sformatf("%0d of %0d upsets injected", upsets, upsets_wanted));
      if (tmr_events == 0) fail("no TMR event seen for the injected upsets");
      if (lines_corrected == 0) fail("no corrected line read after the injected upsets");
      if (end_hdr_upsets == 0) fail("no upset in the header of a queued end record");
      $display(
          "%s: %0d upsets (%0d in queued end headers), %0d TMR events, %0d corrected line reads",
          Name, upsets, end_hdr_upsets, tmr_events, lines_corrected);
    end else begin
      phase         = PHASE_RANDOM;
      tmr_events    = 0;
      parity_wanted = 20;
      run_frames(80, 400_000);
      if (parity_flips != parity_wanted)
        fail($sformatf("%0d of %0d header parity flips injected", parity_flips, parity_wanted));
      expect_field("header parity reports", tmr_events, parity_flips);
      $display("%s: %0d header parity flips, %0d TMR events", Name, parity_flips, tmr_events);
    end
    check_epoch("random");
    $display("%s: %0d latents of -128 or +127 read back", Name, latent_extremes);
    if (latent_extremes == 0) fail("no latent of -128 or +127 read back");

    // throughput, with one free slot per slice as the input leaves it
    clear_model();
    phase           = PHASE_THROUGHPUT;
    bubble_percent  = 0;
    drain_per_cycle = 4;
    drain_percent   = 100;
    run_frames(3, 100_000);
    check_epoch("throughput");
    if (lost_slots != 0)
      fail($sformatf("%0d slots lost to credit at 1,022 bits per block", lost_slots));

    run_fifo_errors();
    for (int point = 0; point < REFUSE_POINTS; point++) run_refusal(refuse_point_e'(point));
    if (RAD_HARD) begin
      clear_model();
      run_wrong_count();
    end

    if (errors == 0) begin
      $display("PASS %s", Name);
    end else begin
      $display("FAIL %s", Name);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("%s: watchdog expired", Name);
    $display("FAIL %s", Name);
    $finish;
  end

endmodule
