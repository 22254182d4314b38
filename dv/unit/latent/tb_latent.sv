// ============================================================================
// tb_latent.sv : pag_enc and pag_dec unit test against the model
// ============================================================================

module tb_latent;

  import pag_pkg::*;

  localparam string Name = "tb_latent";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 400_000;
  localparam int Pixels = BLOCK_PIX;
  localparam int Latents = NUM_LATENTS;
  localparam int MaxIndex = IDX_MAX;
  localparam int WeightMax = 127;
  localparam int WeightMin = -128;
  localparam int ShiftCount = 1 << SHIFT_W;
  localparam int FirstRelease = 5;
  localparam int ResetCycles = 5;
  localparam int MaxReports = 20;

  // A bank is rewritten only after the last output of its last block, as
  // the weight store does for a bank whose frames have all ended.
  localparam int BankQuiet = LAT_LATENT_REC + BLK_DIM + 4;

  // slice bounds: E at level 0, max(E, 2^(L-1)) at levels 1 to 7
  localparam int NumBounds = 9;
  localparam int Bounds[NumBounds] = '{0, 1, 2, 3, 4, 8, 16, 32, 64};

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void lat_ref_weight(input int b, input int k, input int i, input int w);
  import "DPI-C" function void lat_ref_shift(input int b, input int k, input int s);
  import "DPI-C" function void lat_ref_dec_shift(input int b, input int t);
  import "DPI-C" function void lat_ref_default(input int b);
  import "DPI-C" function int lat_ref_default_weight(input int k, input int i);
  import "DPI-C" function int lat_ref_default_shift(input int k);
  import "DPI-C" function int lat_ref_default_dec_shift();
  import "DPI-C" function void lat_ref_pixel(input int i, input int x, input int r);
  import "DPI-C" function int lat_ref_block(input int b, input int bound);
  import "DPI-C" function int lat_ref_latent(input int k);
  import "DPI-C" function int lat_ref_error(input int i);
  import "DPI-C" function int lat_ref_rec(input int i);
  import "DPI-C" function int lat_ref_enc_sum(input int k);
  import "DPI-C" function int lat_ref_dec_sum(input int i);
  import "DPI-C" function int pm_compand(input int container);

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct {
    int x[Pixels];
    int refv[Pixels];
    int bank;
    int bound;
  } block_in_t;

  // Encoder case bank: latent k owns pixels pixel[count*k] to
  // pixel[count*k+count-1], with weight `body` on all but the last and
  // `tail` (+1 or -1) on the last. Latents from `active` on are zero.
  typedef struct {
    int count;
    int active;
    int pixel[Pixels];
    int body[Latents];
    int tail[Latents];
    int shift[Latents];
  } support_t;

  // Decoder case bank: latent k has weight sign[k] on its control pixel and
  // no other weight there, every shift s_k is 0, so l_k = sign[k] * d.
  typedef struct {
    int control[Latents];
    int sign[Latents];
    bit is_control[Pixels];
  } control_t;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                   clk;
  logic                   rst_n;
  latent_line_t           mode_latent_line;
  wbank_t         [  1:0] wstore_core_bank;
  latent_set_t            enc_dec_set;
  latent_result_t         dec_mode_result;
  latent_rec_t            dec_mode_rec;

  pag_enc u_enc (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode_enc_line   (mode_latent_line),
      .wstore_core_bank(wstore_core_bank),
      .enc_dec_set     (enc_dec_set)
  );

  pag_dec u_dec (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode_dec_line   (mode_latent_line),
      .enc_dec_set     (enc_dec_set),
      .wstore_core_bank(wstore_core_bank),
      .dec_mode_result (dec_mode_result),
      .dec_mode_rec    (dec_mode_rec)
  );

  bind pag_enc pag_enc_assert u_assert (.*);
  bind pag_dec pag_dec_assert u_assert (.*);

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int urand_range(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic int imin(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int imax(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int iabs(input int a);
    return (a < 0) ? -a : a;
  endfunction

  function automatic int clamp_weight(input int w);
    return imax(WeightMin, imin(WeightMax, w));
  endfunction

  // num / den rounded to nearest, halves away from zero
  function automatic int div_round(input int num, input int den);
    int q;
    q = (iabs(num) + iabs(den) / 2) / iabs(den);
    return ((num < 0) != (den < 0)) ? -q : q;
  endfunction

  function automatic int random_weight();
    return urand_range(WeightMin, WeightMax);
  endfunction

  function automatic int random_bound();
    return Bounds[urand_range(0, NumBounds - 1)];
  endfunction

  function automatic int bound_index(input int bound);
    for (int n = 0; n < NumBounds; n++) if (Bounds[n] == bound) return n;
    return -1;
  endfunction

  function automatic block_in_t new_block(input int bank, input int bound);
    block_in_t blk;
    for (int i = 0; i < Pixels; i++) begin
      blk.x[i]    = 0;
      blk.refv[i] = 0;
    end
    blk.bank  = bank;
    blk.bound = bound;
    return blk;
  endfunction

  // residual d at pixel i over a random reference that keeps both in range
  function automatic void place(inout block_in_t blk, input int i, input int d);
    blk.refv[i] = urand_range((d < 0) ? -d : 0, (d > 0) ? MaxIndex - d : MaxIndex);
    blk.x[i]    = blk.refv[i] + d;
  endfunction

  function automatic void shuffle(inout int values[Pixels]);
    for (int i = Pixels - 1; i > 0; i--) begin
      int j;
      int keep;
      j         = urand_range(0, i);
      keep      = values[i];
      values[i] = values[j];
      values[j] = keep;
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  int    cycle;
  int    last_cycle;
  int    next_cycle;
  int    errors;
  int    reports;
  int    checked_sets;
  int    checked_results;
  int    checked_recs;
  int    checked_idle;
  int    reset_assert  [$];
  int    reset_release [$];
  int    dropped_outputs;
  string label;

  task automatic fail(input string what);
    errors++;
    if (reports < MaxReports) $error("%s: cycle %0d: %s", Name, cycle, what);
    reports++;
  endtask

  // ==========================================================================
  // Banks
  // ==========================================================================
  wbank_t bank_sched    [int];  // key 2 * cycle + bank
  wbank_t plan_bank     [  2];
  int     bank_last_use [  2];
  int     bank_ready    [  2];
  int     bank_loads;

  function automatic wbank_t blank_bank();
    wbank_t bank;
    bank        = '0;
    bank.set_id = SET_ID_W'($urandom);
    return bank;
  endfunction

  function automatic wbank_t default_bank();
    wbank_t bank;
    bank.weight    = pag_weights_pkg::DEFAULT_WEIGHT;
    bank.shift     = {NUM_LATENTS{SHIFT_RESET}};
    bank.dec_shift = SHIFT_RESET;
    bank.set_id    = '0;
    return bank;
  endfunction

  function automatic wbank_t junk_bank();
    wbank_t bank;
    for (int n = 0; n < $bits(wbank_t); n += 32) bank[n+:32] = $urandom;
    return bank;
  endfunction

  // Takes effect once no block of the bank is in flight, at or after the
  // next free slot. Until then the bank holds junk for a few cycles, as
  // when software writes the shadow bank word by word. With `model_default`
  // the model uses its own default table in place of the bank's contents.
  task automatic load_bank(input int b, input wbank_t value, input bit model_default);
    int free;
    int c;
    free = imax(next_cycle, imax(bank_last_use[b] + BankQuiet, bank_ready[b] + 1));
    c    = free + urand_range(0, 4);
    for (int g = free; g < c; g++) bank_sched[2*g+b] = junk_bank();
    bank_sched[2*c+b] = value;
    plan_bank[b]      = value;
    bank_ready[b]     = c;
    bank_loads++;
    if (model_default) begin
      lat_ref_default(b);
    end else begin
      for (int k = 0; k < Latents; k++) begin
        for (int i = 0; i < Pixels; i++) begin
          lat_ref_weight(b, k, i, int'($signed(value.weight[k][i])));
        end
        lat_ref_shift(b, k, int'(value.shift[k]));
      end
      lat_ref_dec_shift(b, int'(value.dec_shift));
    end
  endtask

  // random weights of a few kinds, with shifts that suit them
  function automatic wbank_t random_bank(input int kind);
    /* verilator no_inline_task */
    wbank_t bank;
    bank = blank_bank();
    for (int k = 0; k < Latents; k++) begin
      for (int i = 0; i < Pixels; i++) begin
        int w;
        case (kind)
          0, 1:    w = random_weight();
          2:       w = (urand_range(0, 6) == 0) ? random_weight() : 0;
          3:       w = urand_range(-8, 8);
          4:       w = (urand_range(0, 1) == 1) ? WeightMax : WeightMin;
          default: w = int'($signed(pag_weights_pkg::DEFAULT_WEIGHT[k][i]));
        endcase
        bank.weight[k][i] = WEIGHT_W'(w);
      end
      case (kind)
        0:       bank.shift[k] = SHIFT_W'(urand_range(0, ShiftCount - 1));
        1:       bank.shift[k] = SHIFT_W'(urand_range(9, 13));
        2, 3:    bank.shift[k] = SHIFT_W'(urand_range(0, 8));
        4:       bank.shift[k] = SHIFT_W'(urand_range(10, 15));
        default: bank.shift[k] = SHIFT_W'(urand_range(6, 11));
      endcase
    end
    case (kind)
      0:       bank.dec_shift = SHIFT_W'(urand_range(0, ShiftCount - 1));
      1:       bank.dec_shift = SHIFT_W'(urand_range(8, 13));
      2, 3:    bank.dec_shift = SHIFT_W'(urand_range(0, 8));
      4:       bank.dec_shift = SHIFT_W'(urand_range(10, 15));
      default: bank.dec_shift = SHIFT_W'(urand_range(6, 11));
    endcase
    return bank;
  endfunction

  // ==========================================================================
  // Schedules and expectations, keyed by cycle
  // ==========================================================================
  latent_line_t   line_sched    [int];
  latent_set_t    exp_set       [int];
  latent_result_t exp_result    [int];
  latent_rec_t    exp_rec       [int];
  int             set_owner     [int];
  int             result_owner  [int];
  int             rec_owner     [int];

  block_in_t      blocks        [  $];
  int             block_cycle   [  $];
  string          block_label   [  $];

  // ==========================================================================
  // Coverage, from the model's values
  // ==========================================================================
  int             cov_enc_half  [ShiftCount][2];  // a_k + 2^(s-1) on a multiple of 2^s
  int             cov_dec_half  [ShiftCount][2];  // b_i + 2^(t-1) on a multiple of 2^t
  int             cov_shift     [ShiftCount];  // unsaturated nonzero latents
  int             cov_dec_shift [ShiftCount];  // nonzero corrections
  int             cov_sat       [6];  // previous saturation: 126, 127, 128, -127, -128, -129
  int             cov_sat_far   [2];
  int             cov_clamp     [4];  // ref + e below 0, at 0, at 767, above 767
  int             cov_met       [NumBounds];
  int             cov_missed    [NumBounds];
  int             cov_ok        [2];
  int             cov_extreme;
  int             cov_bank      [2];

  localparam int SatValues[6] = '{126, 127, 128, -127, -128, -129};

  task automatic sample_coverage(input block_in_t blk, input int ok);
    wbank_t bank;
    int     t;
    int     worst;
    bit     extreme;
    bank    = plan_bank[blk.bank];
    t       = int'(bank.dec_shift);
    worst   = 0;
    extreme = 1'b1;
    cov_ok[ok]++;
    cov_bank[blk.bank]++;

    for (int k = 0; k < Latents; k++) begin
      int s;
      int a;
      int v;
      s = int'(bank.shift[k]);
      a = lat_ref_enc_sum(k);
      v = a;
      if (s > 0) begin
        v = (a + (1 << (s - 1))) >>> s;
        if ((a + (1 << (s - 1))) % (1 << s) == 0) cov_enc_half[s][(a < 0)?1 : 0]++;
      end
      for (int n = 0; n < 6; n++) if (v == SatValues[n]) cov_sat[n]++;
      if (v > 128) cov_sat_far[0]++;
      if (v < -129) cov_sat_far[1]++;
      if (v != 0 && v >= WeightMin && v <= WeightMax) cov_shift[s]++;
    end

    for (int i = 0; i < Pixels; i++) begin
      int b;
      int e;
      int sum;
      b   = lat_ref_dec_sum(i);
      e   = lat_ref_error(i);
      sum = blk.refv[i] + e;
      if (t > 0 && (b + (1 << (t - 1))) % (1 << t) == 0) cov_dec_half[t][(b < 0)?1 : 0]++;
      if (e != 0) cov_dec_shift[t]++;
      if (sum < 0) cov_clamp[0]++;
      if (sum == 0) cov_clamp[1]++;
      if (sum == MaxIndex) cov_clamp[2]++;
      if (sum > MaxIndex) cov_clamp[3]++;
      worst = imax(worst, iabs(lat_ref_rec(i) - blk.x[i]));
      if (iabs(blk.x[i] - blk.refv[i]) != MaxIndex) extreme = 1'b0;
    end

    if (bound_index(blk.bound) >= 0) begin
      if (worst == blk.bound) cov_met[bound_index(blk.bound)]++;
      if (worst == blk.bound + 1) cov_missed[bound_index(blk.bound)]++;
    end
    if (extreme) cov_extreme++;
  endtask

  // ==========================================================================
  // Block schedule
  // ==========================================================================
  // Admission in cycle a, at least a slot after the last one and not previous
  // the block's bank holds its weights. Lines, latents, result and
  // reconstruction follow at the fixed offsets of the LATENT path.
  task automatic add_block(input block_in_t blk, input int extra);
    latent_set_t    set;
    latent_result_t result;
    int             a;
    int             ok;
    int             number;

    a                       = imax(next_cycle + extra, bank_ready[blk.bank]);
    next_cycle              = a + SLOT_CYCLES;
    bank_last_use[blk.bank] = a;
    number                  = blocks.size();
    blocks.push_back(blk);
    block_cycle.push_back(a);
    block_label.push_back(label);

    for (int i = 0; i < Pixels; i++) begin
      if (blk.x[i] < 0 || blk.x[i] > MaxIndex || blk.refv[i] < 0 || blk.refv[i] > MaxIndex) begin
        $fatal(1, "%s: block %0d (%s) pixel %0d out of range", Name, number, label, i);
      end
      lat_ref_pixel(i, blk.x[i], blk.refv[i]);
    end
    ok = lat_ref_block(blk.bank, blk.bound);

    for (int r = 0; r < BLK_DIM; r++) begin
      latent_line_t line;
      line.valid = 1'b1;
      line.line  = LINE_IDX_W'(r);
      line.bank  = 1'(blk.bank);
      line.bound = BOUND_W'(blk.bound);
      for (int c = 0; c < LINE_PIX; c++) begin
        line.diff[c]    = RES_W'(blk.x[8*r+c] - blk.refv[8*r+c]);
        line.cur[c]     = IDX_W'(blk.x[8*r+c]);
        line.ref_pix[c] = IDX_W'(blk.refv[8*r+c]);
      end
      line_sched[a+LAT_ENC_IN+r] = line;
    end

    set.valid = 1'b1;
    set.bank  = 1'(blk.bank);
    for (int k = 0; k < Latents; k++) set.latent[k] = LATENT_W'(lat_ref_latent(k));
    exp_set[a+LAT_LATENTS]   = set;
    set_owner[a+LAT_LATENTS] = number;

    result.valid                 = 1'b1;
    result.ok                    = 1'(ok);
    result.latent                = set.latent;
    exp_result[a+LAT_LATENT_OK]   = result;
    result_owner[a+LAT_LATENT_OK] = number;

    for (int r = 0; r < BLK_DIM; r++) begin
      latent_rec_t rec;
      rec.valid = 1'b1;
      rec.line  = LINE_IDX_W'(r);
      for (int c = 0; c < LINE_PIX; c++) rec.pix[c] = IDX_W'(lat_ref_rec(8 * r + c));
      exp_rec[a+LAT_LATENT_REC+r]   = rec;
      rec_owner[a+LAT_LATENT_REC+r] = number;
    end

    sample_coverage(blk, ok);
  endtask

  // ==========================================================================
  // Case builders
  // ==========================================================================
  // Beamline-like blocks: Poisson background near 0.5 photons, moving Bragg
  // peaks up to 4,000 counts, beam off and saturation.
  function automatic int photons();
    int u;
    u = urand_range(0, 999);
    if (u < 607) return 0;
    if (u < 910) return 1;
    if (u < 986) return 2;
    if (u < 998) return 3;
    return 4;
  endfunction

  function automatic int peak_counts(input real amplitude, input real sigma, input real row,
                                     input real col, input int r, input int c);
    real dr;
    real dc;
    dr = real'(r) - row;
    dc = real'(c) - col;
    return int'(amplitude * $exp(-(dr * dr + dc * dc) / (2.0 * sigma * sigma)));
  endfunction

  function automatic block_in_t beamline_block(input int kind, input int bank, input int bound);
    /* verilator no_inline_task */
    block_in_t blk;
    real       amplitude;
    real       sigma;
    real       row;
    real       col;
    real       move_row;
    real       move_col;
    real       scale;
    blk       = new_block(bank, bound);
    amplitude = real'(urand_range(200, 4000));
    sigma     = 0.6 + real'(urand_range(0, 14)) / 10.0;
    row       = real'(urand_range(-10, 80)) / 10.0;
    col       = real'(urand_range(-10, 80)) / 10.0;
    move_row  = real'(urand_range(-10, 10)) / 10.0;
    move_col  = real'(urand_range(-10, 10)) / 10.0;
    scale     = 0.9 + real'(urand_range(0, 20)) / 100.0;
    for (int r = 0; r < BLK_DIM; r++) begin
      for (int c = 0; c < BLK_DIM; c++) begin
        int i;
        int now;
        int previous;
        i      = 8 * r + c;
        now    = photons();
        previous = photons();
        case (kind)
          1: begin  // moving peak
            now += peak_counts(amplitude, sigma, row + move_row, col + move_col, r, c);
            previous += peak_counts(amplitude * scale, sigma, row, col, r, c);
          end
          2: begin  // peak that stays put
            now += peak_counts(amplitude, sigma, row, col, r, c);
            previous += peak_counts(amplitude, sigma, row, col, r, c);
          end
          3: begin  // beam off after a peak
            now = 0;
            previous += peak_counts(amplitude, sigma, row, col, r, c);
          end
          4: begin  // saturated frame
            now = 4095;
          end
          default: ;  // background alone
        endcase
        blk.x[i]    = pm_compand(now);
        blk.refv[i] = pm_compand(previous);
      end
    end
    return blk;
  endfunction

  // random residuals of a few kinds
  function automatic block_in_t random_block(input int kind, input int bank, input int bound);
    /* verilator no_inline_task */
    block_in_t blk;
    blk = new_block(bank, bound);
    for (int i = 0; i < Pixels; i++) begin
      case (kind)
        0: begin
          blk.x[i]    = urand_range(0, MaxIndex);
          blk.refv[i] = urand_range(0, MaxIndex);
        end
        1:       place(blk, i, urand_range(-3, 3));
        2:       place(blk, i, urand_range(-60, 60));
        3:       place(blk, i, (urand_range(0, 9) == 0) ? urand_range(-MaxIndex, MaxIndex) : 0);
        default: begin
          blk.x[i]    = (urand_range(0, 1) == 1) ? MaxIndex - urand_range(0, 3) : urand_range(0, 3);
          blk.refv[i] = (urand_range(0, 1) == 1) ? MaxIndex - urand_range(0, 3) : urand_range(0, 3);
        end
      endcase
    end
    return blk;
  endfunction

  // --------------------------------------------------------------------------
  // Encoder cases
  // --------------------------------------------------------------------------
  function automatic support_t new_support(input int count);
    support_t sp;
    sp.count  = count;
    sp.active = Pixels / count;
    for (int i = 0; i < Pixels; i++) sp.pixel[i] = i;
    shuffle(sp.pixel);
    for (int k = 0; k < Latents; k++) begin
      case (urand_range(0, 2))
        0:       sp.body[k] = WeightMax;
        1:       sp.body[k] = WeightMin;
        default: sp.body[k] = (urand_range(0, 1) == 1) ? urand_range(64, 127) : -urand_range(64, 127);
      endcase
      sp.tail[k] = (urand_range(0, 1) == 1) ? 1 : -1;
      sp.shift[k] = k;
    end
    return sp;
  endfunction

  function automatic wbank_t support_bank(input support_t sp, input int t);
    wbank_t bank;
    bank = blank_bank();
    for (int k = 0; k < Latents; k++) begin
      bank.shift[k] = SHIFT_W'(sp.shift[k]);
      if (k < sp.active) begin
        for (int j = 0; j < sp.count; j++) begin
          bank.weight[k][sp.pixel[sp.count*k+j]] =
              WEIGHT_W'((j == sp.count - 1) ? sp.tail[k] : sp.body[k]);
        end
      end
    end
    bank.dec_shift = SHIFT_W'(t);
    return bank;
  endfunction

  // largest a_k a support of the latent reaches, with a margin for the
  // remainder on the tail weight
  function automatic int support_reach(input support_t sp, input int k);
    return (sp.count - 1) * MaxIndex * imin(iabs(sp.body[k]), WeightMax) - 64;
  endfunction

  // a_k for a value v previous saturation: 0 exactly half below v (rounds up
  // to v), 1 one below that (v - 1), 2 top of v's range, 3 anywhere in it
  function automatic int enc_target(input int v, input int s, input int kind);
    int step;
    int half;
    if (s == 0) return v;
    step = 1 << s;
    half = step / 2;
    case (kind)
      0:       return v * step - half;
      1:       return v * step - half - 1;
      2:       return v * step + half - 1;
      default: return v * step - half + urand_range(0, step - 1);
    endcase
  endfunction

  // residuals on the support of latent k summing to `target`
  function automatic void solve_support(input support_t sp, input int k, input int target,
                                        inout block_in_t blk);
    int magnitude;
    int quotient;
    int remaining;
    int d[Pixels];
    magnitude = iabs(sp.body[k]);
    quotient  = div_round(target, sp.body[k]);
    d[sp.count-1] = (target - sp.body[k] * quotient) * sp.tail[k];
    remaining = quotient;
    for (int j = 0; j < sp.count - 1; j++) begin
      int left;
      int low;
      int high;
      left = sp.count - 2 - j;
      low  = imax(-MaxIndex, remaining - left * MaxIndex);
      high = imin(MaxIndex, remaining + left * MaxIndex);
      if (low > high) $fatal(1, "%s: a_%0d = %0d out of reach", Name, k, target);
      d[j] = urand_range(low, high);
      remaining -= d[j];
    end
    if (remaining != 0 || magnitude == 0) $fatal(1, "%s: a_%0d = %0d not met", Name, k, target);
    for (int j = 0; j < sp.count; j++) place(blk, sp.pixel[sp.count*k+j], d[j]);
  endfunction

  // one block with a target value previous saturation for every active latent
  function automatic block_in_t support_block(input support_t sp, input int values[Latents],
                                              input int kinds[Latents], input int bank,
                                              input int bound);
    /* verilator no_inline_task */
    block_in_t blk;
    blk = new_block(bank, bound);
    for (int i = 0; i < Pixels; i++) place(blk, i, urand_range(-MaxIndex, MaxIndex));
    for (int k = 0; k < sp.active; k++) begin
      solve_support(sp, k, enc_target(values[k], sp.shift[k], kinds[k]), blk);
    end
    return blk;
  endfunction

  // largest value previous saturation that latent k reaches at every kind
  function automatic int support_value_max(input support_t sp, input int k);
    return (support_reach(sp, k) - (1 << sp.shift[k])) >> sp.shift[k];
  endfunction

  // --------------------------------------------------------------------------
  // Decoder cases
  // --------------------------------------------------------------------------
  function automatic control_t new_control();
    control_t ct;
    int       order[Pixels];
    for (int i = 0; i < Pixels; i++) begin
      order[i]         = i;
      ct.is_control[i] = 1'b0;
    end
    shuffle(order);
    for (int k = 0; k < Latents; k++) begin
      ct.control[k]              = order[k];
      ct.sign[k]                 = (urand_range(0, 1) == 1) ? 1 : -1;
      ct.is_control[ct.control[k]] = 1'b1;
    end
    return ct;
  endfunction

  function automatic wbank_t control_bank(input control_t ct, input int column[Pixels][Latents],
                                          input int t);
    wbank_t bank;
    bank = blank_bank();
    for (int i = 0; i < Pixels; i++) begin
      for (int k = 0; k < Latents; k++) begin
        if (ct.is_control[i]) begin
          bank.weight[k][i] = WEIGHT_W'((ct.control[k] == i) ? ct.sign[k] : 0);
        end else begin
          bank.weight[k][i] = WEIGHT_W'(column[i][k]);
        end
      end
    end
    bank.dec_shift = SHIFT_W'(t);
    return bank;
  endfunction

  // Weights of one pixel with sum over k of l_k * w_k in [low, high]:
  // random weights, then greedy corrections, largest latent first.
  function automatic bit solve_column(input int latent[Latents], input int low, input int high,
                                      output int weight[Latents]);
    /* verilator no_inline_task */
    int order[Latents];
    for (int k = 0; k < Latents; k++) order[k] = k;
    for (int k = 0; k < Latents; k++) begin
      for (int j = k + 1; j < Latents; j++) begin
        if (iabs(latent[order[j]]) > iabs(latent[order[k]])) begin
          int keep;
          keep     = order[k];
          order[k] = order[j];
          order[j] = keep;
        end
      end
    end
    for (int attempt = 0; attempt < 40; attempt++) begin
      int sum;
      sum = 0;
      for (int k = 0; k < Latents; k++) begin
        weight[k] = (attempt < 30 && urand_range(0, 2) != 0) ? random_weight() : 0;
        sum += latent[k] * weight[k];
      end
      for (int pass = 0; pass < 3; pass++) begin
        for (int n = 0; n < Latents; n++) begin
          int k;
          int change;
          k = order[n];
          if (latent[k] != 0 && (sum < low || sum > high)) begin
            change = clamp_weight(weight[k] + div_round((low + high) / 2 - sum, latent[k]));
            sum += latent[k] * (change - weight[k]);
            weight[k] = change;
          end
        end
      end
      if (sum >= low && sum <= high) return 1'b1;
    end
    return 1'b0;
  endfunction

  // latents with latent 0 at +-1, so that every sum can be met exactly
  function automatic void control_latents(input int spread, output int latent[Latents]);
    latent[0] = (urand_range(0, 1) == 1) ? 1 : -1;
    for (int k = 1; k < Latents; k++) begin
      latent[k] = (urand_range(0, 3) == 0) ? urand_range(WeightMin, WeightMax) :
          urand_range(-spread, spread);
    end
  endfunction

  // control pixels carry the latents, every other residual is zero
  function automatic block_in_t control_block(input control_t ct, input int latent[Latents],
                                              input int bank, input int bound);
    block_in_t blk;
    blk = new_block(bank, bound);
    for (int i = 0; i < Pixels; i++) begin
      blk.refv[i] = urand_range(70, 690);
      blk.x[i]    = blk.refv[i];
    end
    for (int k = 0; k < Latents; k++) place(blk, ct.control[k], ct.sign[k] * latent[k]);
    return blk;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  int test_blocks_start;

  task automatic begin_test(input string what);
    label             = what;
    test_blocks_start = blocks.size();
  endtask

  task automatic end_test();
    $display("%s: %s: %0d blocks", Name, label, blocks.size() - test_blocks_start);
  endtask

  // the weight store's default table against the model's own
  task automatic check_default_table();
    int mismatches;
    mismatches = 0;
    for (int k = 0; k < Latents; k++) begin
      for (int i = 0; i < Pixels; i++) begin
        int table_weight;
        table_weight = int'($signed(pag_weights_pkg::DEFAULT_WEIGHT[k][i]));
        if (table_weight != lat_ref_default_weight(k, i)) begin
          mismatches++;
          if (mismatches <= 4) begin
            fail($sformatf("default weight w_%0d,%0d is %0d, model %0d", k, i, table_weight,
                           lat_ref_default_weight(k, i)));
          end
        end
      end
      if (int'(SHIFT_RESET) != lat_ref_default_shift(k)) begin
        fail($sformatf("default shift s_%0d is %0d, model %0d", k, SHIFT_RESET,
                       lat_ref_default_shift(k)));
      end
    end
    if (int'(SHIFT_RESET) != lat_ref_default_dec_shift()) fail("default decoder shift differs");
    if (mismatches > 0) fail($sformatf("%0d default weights differ from the model", mismatches));
    $display("%s: default table compared, %0d weights differ", Name, mismatches);
  endtask

  // default banks on beamline-like blocks, back to back and alternating
  task automatic test_default(input int count);
    begin_test("default beamline");
    load_bank(0, default_bank(), 1'b1);
    load_bank(1, default_bank(), 1'b1);
    for (int n = 0; n < count; n++) begin
      int bound;
      bound = (urand_range(0, 3) == 0) ? random_bound() : urand_range(0, 3);
      add_block(beamline_block(urand_range(0, 4), n % 2, bound),
                (urand_range(0, 7) == 0) ? urand_range(1, 9) : 0);
    end
    end_test();
  endtask

  // abs(d) = 767 everywhere against weights of +127 and -128
  task automatic test_extremes();
    int dec_shifts[3];
    begin_test("extreme residuals");
    dec_shifts = '{0, 9, 15};
    for (int pattern = 0; pattern < 6; pattern++) begin
      wbank_t bank;
      int     b;
      b    = pattern % 2;
      bank = blank_bank();
      for (int k = 0; k < Latents; k++) begin
        for (int i = 0; i < Pixels; i++) begin
          int w;
          case (pattern)
            0:       w = WeightMax;
            1:       w = WeightMin;
            2:       w = (k % 2 == 0) ? WeightMax : WeightMin;
            3:       w = ((i / 8 + i) % 2 == 0) ? WeightMax : WeightMin;
            4:       w = (i < 32) ? WeightMin : WeightMax;
            default: w = (urand_range(0, 1) == 1) ? WeightMax : WeightMin;
          endcase
          bank.weight[k][i] = WEIGHT_W'(w);
        end
        bank.shift[k] = SHIFT_W'((pattern < 3) ? k : Latents - 1 - k);
      end
      bank.dec_shift = SHIFT_W'(dec_shifts[pattern%3]);
      load_bank(b, bank, 1'b0);
      for (int residual = 0; residual < 6; residual++) begin
        block_in_t blk;
        blk = new_block(b, random_bound());
        for (int i = 0; i < Pixels; i++) begin
          bit up;
          case (residual)
            0:       up = 1'b1;
            1:       up = 1'b0;
            2:       up = ((i / 8 + i) % 2 == 0);
            3:       up = ((i / 8) % 2 == 0);
            4:       up = (i < 32);
            default: up = 1'(urand_range(0, 1));
          endcase
          blk.x[i]    = up ? MaxIndex : 0;
          blk.refv[i] = up ? 0 : MaxIndex;
        end
        add_block(blk, 0);
      end
    end
    end_test();
  endtask

  // s_k = k: rounding at exact halves and one below, both signs
  task automatic test_encoder_rounding(input int count);
    begin_test("encoder rounding");
    for (int n = 0; n < count; n++) begin
      support_t sp;
      int       values[Latents];
      int       kinds [Latents];
      int       b;
      b  = n % 2;
      sp = new_support(4);
      load_bank(b, support_bank(sp, urand_range(0, ShiftCount - 1)), 1'b0);
      for (int k = 0; k < Latents; k++) begin
        int top;
        top       = imin(WeightMax, support_value_max(sp, k));
        kinds[k]  = (urand_range(0, 3) == 0) ? urand_range(1, 3) : 0;
        values[k] = (n % 4 < 2) ? urand_range(1, top) : -urand_range(0, top);
      end
      add_block(support_block(sp, values, kinds, b, random_bound()), 0);
    end
    end_test();
  endtask

  // values previous saturation next to +127 and -128, at every shift
  task automatic test_saturation(input int count);
    begin_test("latent saturation");
    for (int n = 0; n < count; n++) begin
      support_t sp;
      int       values[Latents];
      int       kinds [Latents];
      int       b;
      int       wide;
      b    = n % 2;
      wide = n % 3;
      sp   = new_support((wide == 0) ? 4 : (wide == 1) ? 16 : 64);
      for (int k = 0; k < Latents; k++) begin
        case (wide)
          0:       sp.shift[k] = (k + n) % 12;
          1:       sp.shift[k] = (k < sp.active) ? 12 + (k + n) % 2 : urand_range(0, 15);
          default: sp.shift[k] = (k == 0) ? 14 + n % 2 : urand_range(0, 15);
        endcase
        values[k] = SatValues[(k+n)%6];
        kinds[k]  = urand_range(0, 3);
        if (support_value_max(sp, k) < 129) sp.body[k] = WeightMin;
      end
      load_bank(b, support_bank(sp, urand_range(0, ShiftCount - 1)), 1'b0);
      add_block(support_block(sp, values, kinds, b, random_bound()), 0);
    end
    end_test();
  endtask

  // decoder rounding at exact halves for every t, both signs
  task automatic test_decoder_rounding();
    begin_test("decoder rounding");
    for (int t = 1; t < ShiftCount; t++) begin
      for (int sign = 0; sign < 2; sign++) begin
        for (int repeat_count = 0; repeat_count < 2; repeat_count++) begin
          control_t  ct;
          int        latent[Latents];
          int        column[Pixels][Latents];
          int        b;
          block_in_t blk;
          b  = (4 * t + 2 * sign + repeat_count) % 2;
          ct = new_control();
          control_latents(WeightMax, latent);
          for (int i = 0; i < Pixels; i++) begin
            for (int k = 0; k < Latents; k++) column[i][k] = 0;
            if (!ct.is_control[i]) begin
              int target;
              int odd;
              odd = 2 * urand_range(1, imax(1, 60000 >> t)) - 1;
              if (odd * (1 << (t - 1)) > 60000) odd = 1;
              target = (sign == 0) ? odd * (1 << (t - 1)) : -odd * (1 << (t - 1));
              if (urand_range(0, 2) == 0) begin
                for (int k = 0; k < Latents; k++) column[i][k] = random_weight();
              end else if (!solve_column(latent, target, target, column[i])) begin
                $fatal(1, "%s: b = %0d not met", Name, target);
              end
            end
          end
          load_bank(b, control_bank(ct, column, t), 1'b0);
          blk = control_block(ct, latent, b, random_bound());
          add_block(blk, 0);
        end
      end
    end
    end_test();
  endtask

  // reconstruction clamped at 0 and 767, and landing exactly on them
  task automatic test_clamp(input int count);
    begin_test("reconstruction clamp");
    for (int n = 0; n < count; n++) begin
      control_t  ct;
      int        latent[Latents];
      int        column[Pixels][Latents];
      int        b;
      int        t;
      block_in_t blk;
      b  = n % 2;
      t  = urand_range(4, 8);
      ct = new_control();
      control_latents(64, latent);
      for (int i = 0; i < Pixels; i++) begin
        for (int k = 0; k < Latents; k++) column[i][k] = ct.is_control[i] ? 0 : random_weight();
      end
      load_bank(b, control_bank(ct, column, t), 1'b0);
      blk = control_block(ct, latent, b, random_bound());

      // the correction does not depend on the reference where d = 0
      for (int i = 0; i < Pixels; i++) lat_ref_pixel(i, blk.x[i], blk.refv[i]);
      void'(lat_ref_block(b, 0));
      for (int i = 0; i < Pixels; i++) begin
        int e;
        int pick;
        e = lat_ref_error(i);
        if (!ct.is_control[i] && iabs(e) <= MaxIndex) begin
          pick = urand_range(0, 4);
          if (e < 0 && pick == 0) blk.refv[i] = urand_range(0, -e - 1);
          else if (e <= 0 && pick == 1) blk.refv[i] = -e;
          else if (e >= 0 && pick == 2) blk.refv[i] = MaxIndex - e;
          else if (e > 0 && pick == 3) blk.refv[i] = urand_range(MaxIndex + 1 - e, MaxIndex);
          else blk.refv[i] = urand_range(imax(0, -e), imin(MaxIndex, MaxIndex - e));
          blk.x[i] = blk.refv[i];
        end else if (!ct.is_control[i]) begin
          blk.refv[i] = urand_range(0, MaxIndex);
          blk.x[i]    = blk.refv[i];
        end
      end
      add_block(blk, 0);
    end
    end_test();
  endtask

  // the bound met exactly and missed by one, at every bound a slice can have
  task automatic test_bounds();
    begin_test("error bound");
    for (int index = 0; index < NumBounds; index++) begin
      for (int variant = 0; variant < 5; variant++) begin
        control_t  ct;
        int        latent[Latents];
        int        column[Pixels][Latents];
        int        order[Pixels];
        int        target[Pixels];
        int        bound;
        int        b;
        int        placed;
        block_in_t blk;
        bound = Bounds[index];
        b     = (index + variant) % 2;
        ct    = new_control();
        control_latents(WeightMax, latent);
        for (int i = 0; i < Pixels; i++) begin
          order[i]   = i;
          target[i] = urand_range(-bound, bound);
        end
        shuffle(order);
        placed = 0;
        for (int n = 0; n < Pixels && placed < ((variant == 4) ? 3 : 1); n++) begin
          if (!ct.is_control[order[n]]) begin
            int size;
            size = (variant < 2 || variant == 4) ? bound : bound + 1;
            target[order[n]] = ((variant == 4) ? urand_range(0, 1) == 1 : variant % 2 == 0) ?
                size : -size;
            placed++;
          end
        end
        for (int i = 0; i < Pixels; i++) begin
          for (int k = 0; k < Latents; k++) column[i][k] = 0;
          if (!ct.is_control[i] && !solve_column(latent, target[i], target[i], column[i])) begin
            $fatal(1, "%s: b = %0d not met", Name, target[i]);
          end
        end
        load_bank(b, control_bank(ct, column, 0), 1'b0);
        blk = control_block(ct, latent, b, bound);
        add_block(blk, 0);
      end
    end
    end_test();
  endtask

  // random weights and residuals, banks rewritten while the other is in use
  task automatic test_random(input int count);
    int b;
    begin_test("random");
    load_bank(0, random_bank(urand_range(0, 5)), 1'b0);
    load_bank(1, random_bank(urand_range(0, 5)), 1'b0);
    b = 0;
    for (int n = 0; n < count; n++) begin
      int extra;
      if (n % 25 == 24) load_bank(urand_range(0, 1), random_bank(urand_range(0, 5)), 1'b0);
      b     = (urand_range(0, 3) == 0) ? b : 1 - b;
      extra = (urand_range(0, 3) == 0) ? urand_range(1, 12) : 0;
      if (urand_range(0, 40) == 0) extra = urand_range(20, 60);
      add_block(random_block(urand_range(0, 4), b, random_bound()), extra);
    end
    end_test();
  endtask

  // Reset in mid-traffic: blocks in flight are lost, and the next block's
  // first line comes in the first cycle after the reset.
  task automatic drop_from(input int from);
    int drop[$];
    foreach (exp_set[c]) if (c >= from) drop.push_back(c);
    foreach (drop[n]) exp_set.delete(drop[n]);
    dropped_outputs += drop.size();
    drop.delete();
    foreach (exp_result[c]) if (c >= from) drop.push_back(c);
    foreach (drop[n]) exp_result.delete(drop[n]);
    dropped_outputs += drop.size();
    drop.delete();
    foreach (exp_rec[c]) if (c >= from) drop.push_back(c);
    foreach (drop[n]) exp_rec.delete(drop[n]);
    dropped_outputs += drop.size();
    drop.delete();
    foreach (line_sched[c]) if (c >= from) drop.push_back(c);
    foreach (drop[n]) line_sched.delete(drop[n]);
  endtask

  // Lines offered in reset must be ignored. They stop before the release,
  // so no block is cut into by it.
  task automatic reset_at(input int from);
    int release_cycle;
    release_cycle = from + ResetCycles;
    drop_from(from);
    reset_assert.push_back(from);
    reset_release.push_back(release_cycle);
    for (int c = from; c < release_cycle; c++) begin
      latent_line_t line;
      line       = latent_line_t'($bits(latent_line_t)'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      }));
      line.valid = 1'b1;
      line.line  = LINE_IDX_W'(c - from);
      line_sched[c] = line;
    end
    next_cycle = release_cycle - LAT_ENC_IN;
  endtask

  task automatic test_reset_in_traffic();
    begin_test("reset in traffic");

    // while lines come in
    for (int n = 0; n < 5; n++) add_block(random_block(2, n % 2, random_bound()), 0);
    reset_at(next_cycle - SLOT_CYCLES + LAT_ENC_IN + 3);
    for (int n = 0; n < 8; n++) add_block(random_block(urand_range(0, 4), n % 2, random_bound()), 0);

    // while the decoder sends its lines
    reset_at(next_cycle - SLOT_CYCLES + LAT_LATENT_REC + 2);
    for (int n = 0; n < 8; n++) add_block(random_block(urand_range(0, 4), n % 2, random_bound()), 0);
    end_test();
  endtask

  // ==========================================================================
  // Drive
  // ==========================================================================
  always @(posedge clk) begin
    int           next;
    bit           in_reset;
    latent_line_t line;

    next = cycle + 1;
    cycle <= next;

    in_reset = (next < FirstRelease);
    foreach (reset_assert[n]) begin
      if (next >= reset_assert[n] && next < reset_release[n]) in_reset = 1'b1;
    end
    rst_n <= !in_reset;

    // fields outside a line's cycle are random, so a late read shows as an error
    line = latent_line_t'($bits(latent_line_t)'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    }));
    line.valid = 1'b0;
    if (line_sched.exists(next)) line = line_sched[next];
    mode_latent_line <= line;

    for (int b = 0; b < 2; b++) begin
      if (bank_sched.exists(2 * next + b)) wstore_core_bank[b] <= bank_sched[2*next+b];
    end
  end

  // ==========================================================================
  // Check
  // ==========================================================================
  function automatic string block_text(input int number);
    return $sformatf("block %0d (%s, admitted in cycle %0d, bank %0d, bound %0d)", number,
                     block_label[number], block_cycle[number], blocks[number].bank,
                     blocks[number].bound);
  endfunction

  function automatic string latent_text(input latent_vec_t latent);
    string text;
    text = "";
    for (int k = 0; k < Latents; k++) text = {text, $sformatf(" %0d", $signed(latent[k]))};
    return text;
  endfunction

  // the inputs of a failing block, once, to reduce the case
  bit dumped[int];

  task automatic dump_block(input int number);
    block_in_t blk;
    if (dumped.exists(number) || dumped.size() >= 3) return;
    dumped[number] = 1'b1;
    blk            = blocks[number];
    for (int r = 0; r < BLK_DIM; r++) begin
      string text;
      text = "";
      for (int c = 0; c < LINE_PIX; c++) begin
        text = {text, $sformatf(" %0d/%0d", blk.x[8*r+c], blk.refv[8*r+c])};
      end
      $display("%s: block %0d line %0d x/ref:%s", Name, number, r, text);
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      if (enc_dec_set.valid !== 1'b0 || dec_mode_result.valid !== 1'b0
          || dec_mode_rec.valid !== 1'b0) begin
        fail("output valid in reset");
      end
    end else begin
      if (enc_dec_set.valid !== exp_set.exists(cycle)) begin
        fail($sformatf("latent set valid %b, expected %b", enc_dec_set.valid, exp_set.exists(cycle)
             ));
      end else if (enc_dec_set.valid) begin
        checked_sets++;
        if (enc_dec_set !== exp_set[cycle]) begin
          fail($sformatf("%s: latent set bank %b latents%s, expected bank %b latents%s",
                         block_text(set_owner[cycle]), enc_dec_set.bank,
                         latent_text(enc_dec_set.latent), exp_set[cycle].bank,
                         latent_text(exp_set[cycle].latent)));
          dump_block(set_owner[cycle]);
        end
      end else begin
        checked_idle++;
      end

      if (dec_mode_result.valid !== exp_result.exists(cycle)) begin
        fail($sformatf("result valid %b, expected %b", dec_mode_result.valid,
                       exp_result.exists(cycle)));
      end else if (dec_mode_result.valid) begin
        checked_results++;
        if (dec_mode_result !== exp_result[cycle]) begin
          fail($sformatf("%s: result ok %b latents%s, expected ok %b latents%s",
                         block_text(result_owner[cycle]), dec_mode_result.ok,
                         latent_text(dec_mode_result.latent), exp_result[cycle].ok,
                         latent_text(exp_result[cycle].latent)));
          dump_block(result_owner[cycle]);
        end
      end

      if (dec_mode_rec.valid !== exp_rec.exists(cycle)) begin
        fail($sformatf("reconstruction valid %b, expected %b", dec_mode_rec.valid,
                       exp_rec.exists(cycle)));
      end else if (dec_mode_rec.valid) begin
        checked_recs++;
        if (dec_mode_rec !== exp_rec[cycle]) begin
          string seen;
          string expected;
          seen     = "";
          expected = "";
          for (int c = 0; c < LINE_PIX; c++) begin
            seen     = {seen, $sformatf(" %0d", dec_mode_rec.pix[c])};
            expected = {expected, $sformatf(" %0d", exp_rec[cycle].pix[c])};
          end
          fail($sformatf("%s: line %0d reconstruction%s, expected line %0d%s",
                         block_text(rec_owner[cycle]), dec_mode_rec.line, seen,
                         exp_rec[cycle].line, expected));
          dump_block(rec_owner[cycle]);
        end
      end
    end
  end

  // every constructed corner must have been reached
  task automatic check_cover(input string what, input int hits);
    if (hits == 0) fail($sformatf("cover point %s not reached", what));
  endtask

  task automatic check_covers();
    int total_half;
    int total_sat;
    total_half = 0;
    for (int s = 1; s < ShiftCount; s++) begin
      for (int sign = 0; sign < 2; sign++) begin
        check_cover($sformatf("encoder half, s = %0d, %s", s, sign ? "negative" : "positive"),
                    cov_enc_half[s][sign]);
        check_cover($sformatf("decoder half, t = %0d, %s", s, sign ? "negative" : "positive"),
                    cov_dec_half[s][sign]);
        total_half += cov_enc_half[s][sign] + cov_dec_half[s][sign];
      end
    end
    for (int s = 0; s < ShiftCount; s++) begin
      check_cover($sformatf("latent with s = %0d", s), cov_shift[s]);
      check_cover($sformatf("correction with t = %0d", s), cov_dec_shift[s]);
    end
    total_sat = 0;
    for (int n = 0; n < 6; n++) begin
      check_cover($sformatf("value %0d previous saturation", SatValues[n]), cov_sat[n]);
      total_sat += cov_sat[n];
    end
    check_cover("saturation above 128", cov_sat_far[0]);
    check_cover("saturation below -129", cov_sat_far[1]);
    check_cover("clamp below 0", cov_clamp[0]);
    check_cover("reconstruction at 0", cov_clamp[1]);
    check_cover("reconstruction at 767", cov_clamp[2]);
    check_cover("clamp above 767", cov_clamp[3]);
    for (int n = 0; n < NumBounds; n++) begin
      check_cover($sformatf("bound %0d met exactly", Bounds[n]), cov_met[n]);
      check_cover($sformatf("bound %0d missed by one", Bounds[n]), cov_missed[n]);
    end
    check_cover("ok", cov_ok[1]);
    check_cover("not ok", cov_ok[0]);
    check_cover("abs(d) = 767 at every pixel", cov_extreme);
    check_cover("bank 0", cov_bank[0]);
    check_cover("bank 1", cov_bank[1]);
    $display("%s: cover: exact halves %0d, saturation edges %0d, clamps %0d/%0d/%0d/%0d", Name,
             total_half, total_sat, cov_clamp[0], cov_clamp[1], cov_clamp[2], cov_clamp[3]);
    $display("%s: cover: ok %0d, not ok %0d, extreme blocks %0d, bank loads %0d", Name, cov_ok[1],
             cov_ok[0], cov_extreme, bank_loads);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors          = 0;
    reports         = 0;
    checked_sets    = 0;
    checked_results = 0;
    checked_recs    = 0;
    checked_idle    = 0;
    cov_extreme     = 0;
    for (int s = 0; s < ShiftCount; s++) begin
      cov_enc_half[s]  = '{0, 0};
      cov_dec_half[s]  = '{0, 0};
      cov_shift[s]     = 0;
      cov_dec_shift[s] = 0;
    end
    cov_sat     = '{0, 0, 0, 0, 0, 0};
    cov_sat_far = '{0, 0};
    cov_clamp   = '{0, 0, 0, 0};
    cov_ok      = '{0, 0};
    cov_bank    = '{0, 0};
    for (int n = 0; n < NumBounds; n++) begin
      cov_met[n]    = 0;
      cov_missed[n] = 0;
    end
    cycle           = 0;
    next_cycle      = 12;
    bank_loads      = 0;
    dropped_outputs = 0;
    rst_n           = 1'b0;
    label           = "";
    for (int b = 0; b < 2; b++) begin
      bank_last_use[b]    = -BankQuiet;
      bank_ready[b]       = 0;
      wstore_core_bank[b] = '0;
    end

    check_default_table();
    test_default(200);
    test_extremes();
    test_encoder_rounding(48);
    test_saturation(36);
    test_decoder_rounding();
    test_clamp(24);
    test_bounds();
    test_random(1500);
    test_reset_in_traffic();
    last_cycle = next_cycle + LAT_LATENT_REC + BLK_DIM + 4;

    while (cycle < last_cycle) @(posedge clk);
    @(negedge clk);

    $display("%s: %0d blocks, %0d latent sets, %0d results, %0d reconstructed lines checked",
             Name, blocks.size(), checked_sets, checked_results, checked_recs);
    foreach (reset_assert[n]) begin
      $display("%s: reset in cycles %0d to %0d", Name, reset_assert[n], reset_release[n] - 1);
    end
    $display("%s: %0d outputs in flight dropped by the resets", Name, dropped_outputs);
    check_covers();
    if (checked_sets != exp_set.size() || checked_results != exp_result.size()
        || checked_recs != exp_rec.size()) begin
      fail($sformatf("%0d/%0d/%0d outputs checked of %0d/%0d/%0d expected", checked_sets,
                     checked_results, checked_recs, exp_set.size(), exp_result.size(),
                     exp_rec.size()));
    end
    if (errors == 0 && checked_sets > 0 && checked_results > 0 && checked_recs > 0) begin
      $display("PASS %s", Name);
    end else begin
      $display("FAIL %s", Name);
      $error("%s: %0d errors", Name, errors);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "%s: watchdog expired", Name);
  end

endmodule
