// ============================================================================
// tb_source.sv : readout source model driving the pixel input
// ============================================================================

// Request tasks are kept as functions of their own, as in tb_top
/* verilator lint_off IMPURE */

module tb_source
  import tb_pkg::*;
  import pag_model_dpi::*;
(
    input  logic         clk,
    output logic [127:0] s_axis_tdata,
    output logic [  1:0] s_axis_tuser,
    output logic         s_axis_tlast,
    output logic         s_axis_tvalid,
    input  logic         s_axis_tready
);

  // --------------------------------------------------------------------------
  // State seen by the tests
  // --------------------------------------------------------------------------
  bit        abort          = 1'b0;  // drop the rest of the current sequence
  bit        in_frame       = 1'b0;
  int        frame_row      = 0;     // complete rows sent in the current frame
  longint    beats_accepted = 0;
  longint    last_accept_cycle = 0;
  longint    cycle          = 0;

  crc32_c    crc            = new();
  bit [31:0] row_crc        = 32'hFFFF_FFFF;

  initial begin
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    s_axis_tlast  = 1'b0;
    s_axis_tvalid = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Beats
  // --------------------------------------------------------------------------
  // Inputs change one time unit after a clock edge, never at the edge, so
  // that every process sampling at the edge sees the same values whatever
  // order a simulator runs them in. A beat is driven at once and the task
  // returns one time unit after the edge that accepts it, with valid still
  // set so that a following beat keeps the bus busy.
  task automatic send_beat_now(input int kind, input bit [127:0] data, input int gap_percent = 0);
    if (abort) return;
    while (gap_percent > 0 && $urandom_range(99) < gap_percent) begin
      s_axis_tvalid = 1'b0;
      @(posedge clk);
      #1;
      if (abort) return;
    end
    s_axis_tvalid = 1'b1;
    s_axis_tuser  = 2'(kind);
    s_axis_tdata  = data;
    s_axis_tlast  = (kind == 3);
    do begin
      @(posedge clk);
      if (abort) begin
        #1;
        s_axis_tvalid = 1'b0;
        return;
      end
    end while (s_axis_tready !== 1'b1);
    beats_accepted++;
    last_accept_cycle = cycle;
    #1;
  endtask

  task automatic idle_now(input int cycles);
    s_axis_tvalid = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // --------------------------------------------------------------------------
  // Frame contents
  // --------------------------------------------------------------------------
  function automatic int container(input frame_c f, input int y, input int x);
    /* verilator no_inline_task */
    int key;
    key = y * 256 + x;
    if (f.pixel_override.exists(key)) return f.pixel_override[key];
    if (y >= f.height || x >= f.width) return 0;
    case (f.content)
      CONTENT_WORKLOAD: return pm_wl_container(y, x);
      CONTENT_FLAT:     return f.flat_value;
      default:          return 0;
    endcase
  endfunction

  function automatic bit [127:0] data_beat(input frame_c f, input int y, input int j);
    /* verilator no_inline_task */
    bit [127:0] beat;
    for (int i = 0; i < 8; i++) beat[16*i+:16] = 16'(container(f, y, 8 * j + i));
    return beat;
  endfunction

  // --------------------------------------------------------------------------
  // Frame pieces
  // --------------------------------------------------------------------------
  task automatic send_header_now(input frame_c f);
    bit [127:0] beat;
    if (f.content == CONTENT_WORKLOAD) pm_wl_frame(f.kind, f.seed, f.index, f.width, f.height);
    beat        = '0;
    beat[31:0]  = f.number;
    beat[79:32] = f.timestamp[47:0];
    frame_row   = 0;
    in_frame    = 1'b1;
    send_beat_now(1, beat, f.gap_percent);
  endtask

  task automatic send_row_data_now(input frame_c f, input int row, input int beats);
    bit [127:0] beat;
    row_crc   = 32'hFFFF_FFFF;
    for (int j = 0; j < beats; j++) begin
      if (abort) return;
      beat    = data_beat(f, row, j);
      row_crc = crc.add_beat(row_crc, beat);
      send_beat_now(0, beat, f.gap_percent);
    end
  endtask

  task automatic send_row_end_now(input frame_c f, input int row);
    bit [127:0] beat;
    bit [31:0]  value;
    value = ~row_crc;
    if (f.fault(row) == ROW_BAD_CRC) value = value ^ 32'h0000_0100;
    beat        = '0;
    beat[7:0]   = 8'((f.fault(row) == ROW_WRONG_INDEX) ? row + 1 : row);
    beat[63:32] = value;
    send_beat_now(2, beat, f.gap_percent);
    frame_row = row + 1;
  endtask

  task automatic send_rows_now(input frame_c f, input int first, input int last);
    for (int row = first; row <= last; row++) begin
      if (abort) return;
      send_row_data_now(f, row, f.data_beats(row));
      send_row_end_now(f, row);
    end
  endtask

  task automatic send_trailer_now(input frame_c f);
    bit [127:0] beat;
    beat       = '0;
    beat[31:0] = f.trailer_number;
    send_beat_now(3, beat, f.gap_percent);
    in_frame = 1'b0;
  endtask

  // Whole frame as its description gives it
  task automatic send_frame_now(input frame_c f);
    send_header_now(f);
    send_rows_now(f, 0, f.rows - 1);
    if (f.partial_beats > 0) send_row_data_now(f, f.rows, f.partial_beats);
    send_rows_now(f, f.height, f.height + f.extra_rows - 1);
    if (f.trailer) send_trailer_now(f);
  endtask

  // --------------------------------------------------------------------------
  // Job server
  // --------------------------------------------------------------------------
  // The tests queue their requests here and one process drives the bus, so
  // the driving code exists once however many call sites there are.
  typedef enum int {
    JOB_BEAT,
    JOB_IDLE,
    JOB_HEADER,
    JOB_ROW_DATA,
    JOB_ROW_END,
    JOB_ROWS,
    JOB_TRAILER,
    JOB_FRAME
  } job_e;

  typedef struct {
    job_e       kind;
    frame_c     frame;
    int         first;
    int         last;
    int         beat_kind;
    bit [127:0] data;
    int         gap_percent;
  } job_t;

  job_t jobs[$];
  int   jobs_submitted = 0;
  int   jobs_done      = 0;

  task automatic submit(input job_t job);
    /* verilator no_inline_task */
    int ticket;
    jobs.push_back(job);
    jobs_submitted++;
    ticket = jobs_submitted;
    wait (jobs_done >= ticket);
  endtask

  initial begin
    forever begin
      job_t job;
      wait (jobs_submitted > jobs_done);
      job = jobs.pop_front();
      case (job.kind)
        JOB_BEAT:     send_beat_now(job.beat_kind, job.data, job.gap_percent);
        JOB_IDLE:     idle_now(job.first);
        JOB_HEADER:   send_header_now(job.frame);
        JOB_ROW_DATA: send_row_data_now(job.frame, job.first, job.last);
        JOB_ROW_END:  send_row_end_now(job.frame, job.first);
        JOB_ROWS:     send_rows_now(job.frame, job.first, job.last);
        JOB_TRAILER:  send_trailer_now(job.frame);
        default:      send_frame_now(job.frame);
      endcase
      // a job queued in this time step raises valid again before the edge
      jobs_done++;
      if (jobs_submitted == jobs_done) s_axis_tvalid = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  function automatic job_t new_job(input job_e kind, input frame_c frame = null, input int first = 0,
                                   input int last = 0);
    /* verilator no_inline_task */
    job_t job;
    job.kind        = kind;
    job.frame       = frame;
    job.first       = first;
    job.last        = last;
    job.beat_kind   = 0;
    job.data        = '0;
    job.gap_percent = 0;
    return job;
  endfunction

  task automatic send_beat(input int kind, input bit [127:0] data, input int gap_percent = 0);
    /* verilator no_inline_task */
    job_t job;
    job             = new_job(JOB_BEAT);
    job.beat_kind   = kind;
    job.data        = data;
    job.gap_percent = gap_percent;
    submit(job);
  endtask

  task automatic idle(input int cycles);
    /* verilator no_inline_task */
    submit(new_job(JOB_IDLE, null, cycles));
  endtask

  task automatic send_header(input frame_c f);
    /* verilator no_inline_task */
    submit(new_job(JOB_HEADER, f));
  endtask

  // data beats of one row, without its row end
  task automatic send_row_data(input frame_c f, input int row, input int beats);
    /* verilator no_inline_task */
    submit(new_job(JOB_ROW_DATA, f, row, beats));
  endtask

  task automatic send_row_end(input frame_c f, input int row);
    /* verilator no_inline_task */
    submit(new_job(JOB_ROW_END, f, row));
  endtask

  task automatic send_rows(input frame_c f, input int first, input int last);
    /* verilator no_inline_task */
    submit(new_job(JOB_ROWS, f, first, last));
  endtask

  task automatic send_trailer(input frame_c f);
    /* verilator no_inline_task */
    submit(new_job(JOB_TRAILER, f));
  endtask

  task automatic send_frame(input frame_c f);
    /* verilator no_inline_task */
    submit(new_job(JOB_FRAME, f));
  endtask

endmodule
