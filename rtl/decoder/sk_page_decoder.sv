// Page decoder

module sk_page_decoder
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256,
    parameter int PLANE = 0
) (
    input logic              clk,
    input logic              rst_n,
          sk_ctx_if.user     ctx,
          sk_beat_if.sink    beat,
          sk_fwd_if.reader   fwd,
          sk_elem_if.source  elem,
          sk_event_if.source ev
);

  localparam int WordDepth = 8;
  localparam int WordCountWidth = $clog2(WordDepth + 1);
  localparam int OutDepth = 4;
  localparam int OutCountWidth = $clog2(OutDepth + 1);

  if (MAX_HEAD_DIM != 64 && MAX_HEAD_DIM != 128 && MAX_HEAD_DIM != 256) begin : g_dim_check
    $error("sk_page_decoder MAX_HEAD_DIM must be 64, 128 or 256");
  end
  if (PLANE != 0 && PLANE != 1) begin : g_plane_check
    $error("sk_page_decoder PLANE must be 0 (K) or 1 (V)");
  end

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [CTX_W-1:0]  ctx;
    sk_format_e        format;
    logic              job_end;
  } word_t;

  typedef struct packed {
    sk_elem_tag_t      tag;
    logic              job_end;
    logic [DATA_W-1:0] data;
  } out_t;

  // Buffer plane beats
  word_t                      word_in;
  word_t                      head;
  logic                       word_push;
  logic                       word_pop;
  logic                       head_valid;
  logic  [WordCountWidth-1:0] word_count;
  logic  [WordCountWidth-1:0] word_count_next;
  logic                       beat_ready_q;
  // Pushes are limited by the registered space flag, so the FIFO's own ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       word_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word_in = '{
          data: beat.data,
          ctx: beat.plane.ctx,
          format: beat.plane.format,
          job_end: beat.job_end
      };
  assign word_push = beat.valid && beat_ready_q;
  assign beat.ready = beat_ready_q;

  sk_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(WordDepth)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_push),
      .in_ready (word_in_ready),
      .in_data  (word_in),
      .out_valid(head_valid),
      .out_ready(word_pop),
      .out_data (head),
      .count    (word_count)
  );

  // Offer space only when a slot is known to be free next cycle
  assign word_count_next = word_count + WordCountWidth'(word_push) - WordCountWidth'(word_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_ready_q <= 1'b0;
    end else begin
      beat_ready_q <= word_count_next < WordCountWidth'(WordDepth);
    end
  end

  // Register job geometry per context
  // A job's first beat arrives at least a cycle after its context turns valid, so these
  // registers already hold the new job when the sequencer needs them.
  logic [TILE_TOKEN_W-1:0] pre_lead      [CONTEXTS];
  logic [     TOKEN_W-1:0] pre_count     [CONTEXTS];
  logic [     TOKEN_W-1:0] pre_skip      [CONTEXTS];
  logic [             4:0] pre_new_rows  [CONTEXTS];
  logic [TILE_TOKEN_W-1:0] pre_trail     [CONTEXTS];
  logic [     TOKEN_W-1:0] pre_first     [CONTEXTS];
  logic [     SLICE_W-1:0] pre_slice_last[CONTEXTS];
  logic                    pre_fp8       [CONTEXTS];

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_pre
    logic [TOKEN_W-1:0] start;
    logic [TOKEN_W-1:0] stop;
    logic               empty;

    assign start = ctx.ctx[c].job.token_start;
    assign stop  = ctx.ctx[c].job.token_end;
    assign empty = start == stop;

    always_ff @(posedge clk) begin
      pre_lead[c] <= empty ? '0 : start[TILE_TOKEN_W-1:0];
      pre_count[c] <= stop - start;
      pre_skip[c] <= ctx.ctx[c].job.qpos0 - start;
      pre_new_rows[c] <= ctx.ctx[c].job.new_rows;
      pre_trail[c] <= empty ? '0 : TILE_TOKEN_W'(0) - stop[TILE_TOKEN_W-1:0];
      pre_first[c] <= {start[TOKEN_W-1:TILE_TOKEN_W], TILE_TOKEN_W'(0)};
      pre_fp8[c] <= ctx.ctx[c].job.fp8;
      case (ctx.ctx[c].job.head_dim)
        HD_64:   pre_slice_last[c] <= SLICE_W'(1);
        HD_128:  pre_slice_last[c] <= SLICE_W'(3);
        default: pre_slice_last[c] <= SLICE_W'(7);
      endcase
    end
  end

  // Hold sequencer state
  logic                    in_job;
  logic [       CTX_W-1:0] job_ctx;
  logic [TILE_TOKEN_W-1:0] lead;
  logic [     TOKEN_W-1:0] count;
  logic [     TOKEN_W-1:0] skip;
  logic [             4:0] fwd_left;
  logic [TILE_TOKEN_W-1:0] fwd_row;
  logic [TILE_TOKEN_W-1:0] trail;
  logic [     TOKEN_W-1:0] pos;
  logic [     SLICE_W-1:0] slice;
  logic [     SLICE_W-1:0] slice_last;
  logic                    fp8;
  logic                    dropping;

  // Select registers or, at a job start, the head's context
  logic [       CTX_W-1:0] cur_ctx;
  logic [TILE_TOKEN_W-1:0] cur_lead;
  logic [     TOKEN_W-1:0] cur_count;
  logic [     TOKEN_W-1:0] cur_skip;
  logic [             4:0] cur_fwd_left;
  logic [TILE_TOKEN_W-1:0] cur_fwd_row;
  logic [TILE_TOKEN_W-1:0] cur_trail;
  logic [     TOKEN_W-1:0] cur_pos;
  logic [     SLICE_W-1:0] cur_slice;
  logic [     SLICE_W-1:0] cur_slice_last;
  logic                    cur_fp8;
  logic                    cur_drop;

  always_comb begin
    if (in_job) begin
      cur_ctx = job_ctx;
      cur_lead = lead;
      cur_count = count;
      cur_skip = skip;
      cur_fwd_left = fwd_left;
      cur_fwd_row = fwd_row;
      cur_trail = trail;
      cur_pos = pos;
      cur_slice = slice;
      cur_slice_last = slice_last;
      cur_fp8 = fp8;
      cur_drop = dropping;
    end else begin
      cur_ctx = head.ctx;
      cur_lead = pre_lead[head.ctx];
      cur_count = pre_count[head.ctx];
      cur_skip = pre_skip[head.ctx];
      cur_fwd_left = pre_new_rows[head.ctx];
      cur_fwd_row = '0;
      cur_trail = pre_trail[head.ctx];
      cur_pos = pre_first[head.ctx];
      cur_slice = '0;
      cur_slice_last = pre_slice_last[head.ctx];
      cur_fp8 = pre_fp8[head.ctx];
      cur_drop = 1'b0;
    end
  end

  // Select the plane format
  logic                head_format_ok;
  logic                head_data;
  logic                head_done;
  logic [DATA_W/2-1:0] fp8_half;
  logic [  DATA_W-1:0] fp8_slice;
  logic [  DATA_W-1:0] slice_data;

  assign head_data = head_valid && !head.job_end;

  // Dequantize FP8 halves, the even slice from the low half of the beat
  assign fp8_half  = cur_slice[0] ? head.data[DATA_W-1:DATA_W/2] : head.data[DATA_W/2-1:0];

  for (genvar e = 0; e < SLICE_DIMS; e++) begin : g_fp8
    sk_fp8_to_bf16 u_dequantize (
        .in_code   (fp8_half[FP8_W*e+:FP8_W]),
        .out_result(fp8_slice[BF16_W*e+:BF16_W])
    );
  end

  // Compressed planes are not decoded in this build, so they end the job with a format
  // error instead of passing undecoded data.
  always_comb begin
    case (head.format)
      FMT_BF16: begin
        head_format_ok = !cur_fp8;
        head_done = 1'b1;
        slice_data = head.data;
      end
      FMT_FP8: begin
        head_format_ok = cur_fp8;
        head_done = cur_slice[0];
        slice_data = fp8_slice;
      end
      default: begin
        head_format_ok = 1'b0;
        head_done = 1'b1;
        slice_data = head.data;
      end
    endcase
  end

  // Classify the token
  logic killed;
  logic lead_phase;
  logic range_phase;
  logic trail_phase;
  logic forwarded;
  logic fwd_ready;

  assign killed = cur_drop || ctx.ctx[cur_ctx].kill;
  assign lead_phase = cur_lead != '0;
  assign range_phase = !lead_phase && cur_count != '0;
  assign trail_phase = !lead_phase && !range_phase && cur_trail != '0;
  assign forwarded = cur_skip == '0 && cur_fwd_left != '0;
  assign fwd_ready = fwd.ready[cur_ctx];

  // Count output room with both stages
  logic                     s1_valid;
  logic                     s2_valid;
  logic [OutCountWidth-1:0] out_count;
  logic                     room;

  assign room = (out_count + OutCountWidth'(s1_valid) + OutCountWidth'(s2_valid)) <
      OutCountWidth'(OutDepth);

  // Decide the step
  logic emit;
  logic emit_data;
  logic emit_fwd;
  logic emit_end;
  logic format_error;
  logic end_job;
  logic token_done;

  always_comb begin
    emit = 1'b0;
    emit_data = 1'b0;
    emit_fwd = 1'b0;
    emit_end = 1'b0;
    word_pop = 1'b0;
    format_error = 1'b0;
    if (head_valid || in_job) begin
      if (killed || !(lead_phase || range_phase || trail_phase)) begin
        // Discard data and pass the job end
        if (head_data) begin
          word_pop = 1'b1;
        end else if (head_valid && room) begin
          emit = 1'b1;
          emit_end = 1'b1;
          word_pop = 1'b1;
        end
      end else if (range_phase) begin
        if (head_valid && head.job_end) begin
          // End a truncated stream here
          if (room) begin
            emit = 1'b1;
            emit_end = 1'b1;
            word_pop = 1'b1;
          end
        end else if (head_data && !head_format_ok) begin
          format_error = 1'b1;
        end else if (head_data && room && (!forwarded || fwd_ready)) begin
          emit = 1'b1;
          emit_data = !forwarded;
          emit_fwd = forwarded;
          word_pop = head_done;
        end
      end else if (room) begin
        emit = 1'b1;
      end
    end
  end

  assign end_job = emit_end;
  assign token_done = emit && !emit_end && cur_slice == cur_slice_last;

  // Advance the sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job   <= 1'b0;
      dropping <= 1'b0;
    end else if (end_job) begin
      in_job   <= 1'b0;
      dropping <= 1'b0;
    end else if (head_valid || in_job) begin
      in_job   <= 1'b1;
      dropping <= killed || format_error;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid || in_job) begin
      job_ctx <= cur_ctx;
      slice_last <= cur_slice_last;
      fp8 <= cur_fp8;
      lead <= cur_lead;
      count <= cur_count;
      skip <= cur_skip;
      fwd_left <= cur_fwd_left;
      fwd_row <= cur_fwd_row;
      trail <= cur_trail;
      pos <= cur_pos;
      slice <= cur_slice;
      if (emit && !emit_end) begin
        slice <= token_done ? '0 : cur_slice + 1'b1;
      end
      if (token_done) begin
        pos <= cur_pos + 1'b1;
        if (lead_phase) begin
          lead <= cur_lead - 1'b1;
        end else if (range_phase) begin
          count <= cur_count - 1'b1;
          if (cur_skip != '0) begin
            skip <= cur_skip - 1'b1;
          end else if (cur_fwd_left != '0) begin
            fwd_left <= cur_fwd_left - 1'b1;
            fwd_row  <= cur_fwd_row + 1'b1;
          end
        end else begin
          trail <= cur_trail - 1'b1;
        end
      end
    end
  end

  // Report a format error once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.valid <= 1'b0;
    end else begin
      ev.valid <= format_error;
    end
  end

  always_ff @(posedge clk) begin
    if (format_error) begin
      ev.job <= ctx.ctx[cur_ctx].job.job;
    end
  end

  assign ev.kind   = EV_ERROR;
  assign ev.status = ST_FORMAT;
  assign ev.data   = '0;

  // Issue the forward read
  sk_elem_tag_t              s1_tag;
  logic                      s1_job_end;
  logic                      s1_fwd;
  logic         [DATA_W-1:0] s1_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      fwd.rd_enable <= 1'b0;
    end else begin
      s1_valid <= emit;
      fwd.rd_enable <= emit_fwd;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      s1_tag.ctx <= cur_ctx;
      s1_tag.pos <= cur_pos;
      s1_tag.token <= cur_pos[TILE_TOKEN_W-1:0];
      s1_tag.slice <= cur_slice;
      s1_tag.out_of_range <= !(emit_data || emit_fwd) && !emit_end;
      s1_job_end <= emit_end;
      s1_fwd <= emit_fwd;
      s1_data <= emit_data ? slice_data : '0;
    end
    if (emit_fwd) begin
      fwd.rd_ctx   <= cur_ctx;
      fwd.rd_row   <= cur_fwd_row;
      fwd.rd_slice <= cur_slice;
    end
  end

  // Merge the forward read data
  sk_elem_tag_t              s2_tag;
  logic                      s2_job_end;
  logic                      s2_fwd;
  logic         [DATA_W-1:0] s2_data;
  out_t                      out_in;
  out_t                      out_head;
  // The room count keeps the output FIFO from overflowing, so its ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_tag <= s1_tag;
      s2_job_end <= s1_job_end;
      s2_fwd <= s1_fwd;
      s2_data <= s1_data;
    end
  end

  assign out_in = '{tag: s2_tag, job_end: s2_job_end, data: s2_fwd ? fwd.rd_data : s2_data};

  // Queue element beats
  sk_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(elem.valid),
      .out_ready(elem.ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign elem.data = out_head.data;
  assign elem.tag = out_head.tag;
  assign elem.job_end = out_head.job_end;

endmodule
