// ============================================================================
// pag_ingest_pkg.sv : parser step types of the input unit
// ============================================================================

package pag_ingest_pkg;

  import pag_pkg::*;

  localparam int BEAT_COUNT_W = 16;  // data beats of a row, saturating
  localparam int POSITION_W = 9;  // rows completed, 0 to 256
  localparam int SLICE_COUNT_W = 6;  // slices, 0 to 32
  localparam int QUEUE_PTR_W = $clog2(SLICE_QUEUE) + 1;
  localparam int PIX_COUNT_W = 4;  // pixels of a beat, 0 to 8
  localparam int CAUSE_W = 3;

  // What the second parser stage does with the cycle
  typedef enum logic [3:0] {
    STEP_NONE    = 4'd0,
    STEP_DATA    = 4'd1,  // data beat inside a row
    STEP_DROP    = 4'd2,  // beat out of frame or past the last row
    STEP_ROW_END = 4'd3,
    STEP_HEADER  = 4'd4,
    STEP_TRAILER = 4'd5,
    STEP_PARTIAL = 4'd6,  // partly received slice closed by the frame end
    STEP_MISSING = 4'd7,  // slice with no beat
    STEP_END     = 4'd8   // frame end after a close
  } step_kind_e;

  typedef struct packed {
    step_kind_e              kind;
    logic [S_DATA_W-1:0]     data;
    logic [TAG_W-1:0]        tag;
    logic                    half;
    logic [POSITION_W-1:0]   position;      // rows completed before this step
    logic [BEAT_COUNT_W-1:0] beats;         // row end: data beats received
    logic                    length_error;  // row end
    logic                    write;         // data: inside the ROI width
    logic [BCOORD_W-1:0]     column;        // data
    logic [BCOORD_W-1:0]     slice;         // missing slice
    logic                    gap;           // header
    logic                    frame_end;     // trailer that ends a complete frame
    logic                    truncated;     // end
  } step_t;

  // Close of a frame with rows missing, reported from the close itself
  typedef struct packed {
    logic                  valid;
    logic [CAUSE_W-1:0]    cause;
    logic [POSITION_W-1:0] position;      // rows completed
    logic [3:0]            missing_rows;  // rows of a partly received slice
  } close_t;

endpackage
