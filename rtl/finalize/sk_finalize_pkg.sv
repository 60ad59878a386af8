// Finalize definitions

package sk_finalize_pkg;
  import sk_pkg::*;

  // Write-beat buffer shared by output rows and LSE
  localparam int BUFFER_BEATS = 128;
  localparam int BUFFER_W = $clog2(BUFFER_BEATS);
  localparam int BUFFER_COUNT_W = BUFFER_W + 1;

  // Beat geometry
  localparam int PAIRS_PER_BEAT = ELEMS_PER_BEAT / 2;
  localparam int PAIR_W = $clog2(PAIRS_PER_BEAT);
  localparam int LSE_PER_BEAT = DATA_W / FP32_W;
  localparam int LSE_BEATS = MAX_ROWS / LSE_PER_BEAT;
  localparam int LSE_BEAT_W = $clog2(LSE_BEATS);
  localparam int SLICE_SHIFT_W = 2;
  localparam int ROW_BEATS_MAX = 256 / SLICE_DIMS;
  localparam int REGION_BEATS_W = $clog2(MAX_ROWS * ROW_BEATS_MAX + 1);

  // Job handed from the row stage to the normalizer and the write sequencer
  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic                killed;
    logic [CTX_W-1:0]    ctx;
    logic [ROWS_W-1:0]   rows;
    sk_head_dim_e        head_dim;
    logic [ADDR_W-1:0]   out_addr;
    logic [ADDR_W-1:0]   lse_addr;
    logic [MAX_ROWS-1:0] masked;
  } final_job_t;

  // log2 of the output beats per row
  function automatic logic [SLICE_SHIFT_W-1:0] slice_shift(sk_head_dim_e code);
    case (code)
      HD_64:   return SLICE_SHIFT_W'(1);
      HD_128:  return SLICE_SHIFT_W'(2);
      default: return SLICE_SHIFT_W'(3);
    endcase
  endfunction

endpackage
