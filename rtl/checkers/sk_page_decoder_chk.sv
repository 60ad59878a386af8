// Page decoder checker

module sk_page_decoder_chk
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input logic                        clk,
    input logic                        rst_n,
    input sk_ctx_t                     ctx_state    [CONTEXTS],
    input logic                        beat_valid,
    input logic                        beat_ready,
    input logic         [  DATA_W-1:0] beat_data,
    input sk_plane_t                   beat_plane,
    input logic                        beat_sop,
    input logic                        beat_eop,
    input logic                        beat_job_end,
    input logic                        elem_valid,
    input logic                        elem_ready,
    input logic         [  DATA_W-1:0] elem_data,
    input sk_elem_tag_t                elem_tag,
    input logic                        elem_job_end,
    input logic                        fwd_rd_enable,
    input logic         [   CTX_W-1:0] fwd_rd_ctx,
    input logic         [ SLICE_W-1:0] fwd_rd_slice,
    input logic         [CONTEXTS-1:0] fwd_ready,
    input logic                        word_push,
    input logic                        word_in_ready,
    input logic                        word_aligned,
    input logic                        out_push,
    input logic                        out_in_ready,
    input logic                        range_phase,
    input logic                        head_valid,
    input logic                        head_job_end,
    input logic                        killed,
    input logic                        format_error,
    input logic         [   CTX_W-1:0] error_ctx,
    input logic                        step_valid,
    input logic                        plane_valid,
    input logic                        plane_start,
    input logic                        plane_room
);

  default clocking @(posedge clk);
  endclocking

  // Judge nothing across a reset
  logic past_valid;

  sk_reset_chk u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(past_valid)
  );

  default disable iff (!rst_n || !$sampled(
      past_valid
  ));

  logic beat_take;
  logic elem_take;

  assign beat_take = beat_valid && beat_ready;
  assign elem_take = elem_valid && elem_ready;

  // Check handshakes
  sk_handshake_chk #(
      .WIDTH(DATA_W + $bits(sk_plane_t) + 3)
  ) u_beat_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(beat_valid),
      .ready(beat_ready),
      .data ({beat_data, beat_plane, beat_sop, beat_eop, beat_job_end})
  );

  sk_handshake_chk #(
      .WIDTH(DATA_W + $bits(sk_elem_tag_t) + 1)
  ) u_elem_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(elem_valid),
      .ready(elem_ready),
      .data ({elem_data, elem_tag, elem_job_end})
  );

  // Check FIFO space
  assert_word_space :
  assert property (word_push |-> word_in_ready)
  else $error("word FIFO push without space");

  assert_word_aligned :
  assert property (word_aligned)
  else $error("word data and plane FIFOs out of step");

  assert_out_space :
  assert property (out_push |-> out_in_ready)
  else $error("output FIFO push without space");

  // Check the compressed path
  assert_plane_space :
  assert property (plane_start |-> plane_room)
  else $error("compressed plane start without space");

  assert_step_plane :
  assert property (step_valid |-> plane_valid)
  else $error("decoded step without an open plane");

  // Check forward reads
  assert_fwd_ready :
  assert property (fwd_rd_enable |-> fwd_ready[fwd_rd_ctx])
  else $error("forward buffer read before ready");

  assert_fwd_slice :
  assert property (fwd_rd_enable |-> 32'(fwd_rd_slice) * SLICE_DIMS < MAX_HEAD_DIM)
  else $error("forward slice above MAX_HEAD_DIM");

  // Allow early ends only when dropping
  assert_no_truncation :
  assert property (range_phase && head_valid && head_job_end |-> killed)
  else $error("job end arrived before the last in-range token");

  // Require a settled context snapshot
  logic [CONTEXTS-1:0] ctx_valid_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_valid_q[c] <= ctx_state[c].valid;
    end
  end

  assert_beat_context :
  assert property (beat_valid |-> ctx_valid_q[beat_plane.ctx] && ctx_state[beat_plane.ctx].valid)
  else $error("plane beat for a context without a job");

  // Check output tags
  assert_zero_out_of_range :
  assert property (elem_valid && elem_tag.out_of_range |-> elem_data == '0)
  else $error("out-of-range token carries data");

  assert_token_tag :
  assert property (elem_valid && !elem_job_end |-> elem_tag.token == elem_tag.pos[TILE_TOKEN_W-1:0])
  else $error("token tag differs from position");

  // Check plane geometry from the fetch
  function automatic logic [SLICE_W:0] slices_per_token(sk_head_dim_e code);
    case (code)
      HD_64:   return (SLICE_W + 1)'(2);
      HD_128:  return (SLICE_W + 1)'(4);
      default: return (SLICE_W + 1)'(8);
    endcase
  endfunction

  sk_head_dim_e               beat_head_dim;
  sk_page_e                   beat_page;
  logic         [TOKEN_W-1:0] beat_start;
  logic         [TOKEN_W-1:0] beat_stop;
  logic         [       12:0] plane_tokens;
  logic         [TOKEN_W-1:0] page_base;
  logic         [TOKEN_W-1:0] page_size;
  logic         [TOKEN_W-1:0] expect_lo;
  logic         [TOKEN_W-1:0] expect_hi;
  logic         [TOKEN_W-1:0] page_stop;
  logic         [  TOKEN_W:0] page_end;
  logic         [       12:0] expect_beats;
  logic         [       12:0] plane_beats;
  logic         [       12:0] plane_beats_now;

  assign beat_head_dim = ctx_state[beat_plane.ctx].job.head_dim;
  assign beat_page = ctx_state[beat_plane.ctx].job.page;
  assign beat_start = ctx_state[beat_plane.ctx].job.token_start;
  assign beat_stop = ctx_state[beat_plane.ctx].job.token_end;
  // The fetch gives the first token of the plane and the token after its last one
  assign plane_tokens = 13'(beat_plane.token_hi) - 13'(beat_plane.token_lo);
  assign page_size = TOKEN_W'(page_tokens(beat_page));
  assign page_base = TOKEN_W'(beat_plane.block) * page_size;
  // Form the page end in one bit more, because the last block of the field ends at 2^32
  assign page_end = {1'b0, page_base} + {1'b0, page_size};
  assign page_stop = ({1'b0, beat_stop} < page_end) ? beat_stop : TOKEN_W'(page_end);
  assign expect_lo = (beat_start > page_base) ? beat_start - page_base : '0;
  assign expect_hi = page_stop - page_base;
  assign plane_beats_now = beat_sop ? 13'd1 : plane_beats + 13'd1;

  always_comb begin
    case (beat_plane.format)
      FMT_BF16: expect_beats = plane_tokens * 13'(slices_per_token(beat_head_dim));
      FMT_FP8:  expect_beats = plane_tokens * 13'(slices_per_token(beat_head_dim)) >> 1;
      // A compressed plane is read whole, and for one line when its length is zero
      default:  expect_beats = (beat_plane.lines == '0) ? 13'd1 : 13'(beat_plane.lines);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plane_beats <= '0;
    end else if (beat_take && !beat_job_end) begin
      plane_beats <= plane_beats_now;
    end
  end

  assert_head_dim :
  assert property (beat_valid |-> head_dim_elems(beat_head_dim) <= MAX_HEAD_DIM)
  else $error("job head dimension above MAX_HEAD_DIM");

  assert_plane_range :
  assert property (beat_valid && beat_sop && !beat_job_end && beat_plane.format != FMT_COMP |->
      TOKEN_W'(beat_plane.token_lo) == expect_lo && TOKEN_W'(beat_plane.token_hi) == expect_hi)
  else $error("plane token range differs from the job range");

  assert_plane_length :
  assert property (beat_take && beat_eop && !beat_job_end && beat_plane.format != FMT_RSVD |->
      plane_beats_now == expect_beats)
  else $error("plane beat count differs from its token range");

  // Check whole tiles in token-major order
  logic                last_valid;
  logic                last_job_end;
  logic [ TOKEN_W-1:0] last_pos;
  logic [ SLICE_W-1:0] last_slice;
  logic [ SLICE_W-1:0] slice_last;
  logic                continues;
  logic                next_token;
  logic                elem_killed;

  logic [CONTEXTS-1:0] refused;

  assign slice_last  = SLICE_W'(slices_per_token(ctx_state[elem_tag.ctx].job.head_dim) - 1'b1);
  assign elem_killed = ctx_state[elem_tag.ctx].kill || refused[elem_tag.ctx];

  // Treat refused jobs like killed ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (format_error && error_ctx == CTX_W'(c)) begin
          refused[c] <= 1'b1;
        end else if (elem_take && elem_job_end && elem_tag.ctx == CTX_W'(c)) begin
          refused[c] <= 1'b0;
        end
      end
    end
  end
  assign continues = elem_tag.pos == last_pos && elem_tag.slice == last_slice + 1'b1;
  assign next_token = elem_tag.pos == last_pos + 1'b1 && elem_tag.slice == '0 &&
      last_slice == slice_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid   <= 1'b0;
      last_job_end <= 1'b1;
    end else if (elem_take) begin
      last_valid   <= 1'b1;
      last_job_end <= elem_job_end;
      last_pos     <= elem_tag.pos;
      last_slice   <= elem_tag.slice;
    end
  end

  assert_tile_start :
  assert property (elem_take && !elem_job_end && last_job_end |->
      elem_tag.token == '0 && elem_tag.slice == '0)
  else $error("job does not start at a tile boundary");

  assert_slice_order :
  assert property (elem_take && !elem_job_end && !last_job_end && !elem_killed |->
      continues || next_token)
  else $error("element beats out of order");

  assert_tile_complete :
  assert property (elem_take && elem_job_end && last_valid && !last_job_end && !elem_killed |->
      last_pos[TILE_TOKEN_W-1:0] == '1 && last_slice == slice_last)
  else $error("job ended inside a tile");

endmodule
