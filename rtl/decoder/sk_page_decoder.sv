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
  localparam int PlaneDepth = WordDepth + 2;
  // Step count width of sk_comp_decoder
  localparam int StepsWidth = 10;

  if (MAX_HEAD_DIM != 64 && MAX_HEAD_DIM != 128 && MAX_HEAD_DIM != 256) begin : g_dim_check
    $error("sk_page_decoder MAX_HEAD_DIM must be 64, 128 or 256");
  end
  if (PLANE != 0 && PLANE != 1) begin : g_plane_check
    $error("sk_page_decoder PLANE must be 0 (K) or 1 (V)");
  end

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    sk_format_e         format;
    logic [6:0]         token_lo;
    logic [6:0]         token_hi;
    logic [LINES_W-1:0] lines;
    logic               sop;
    logic               job_end;
  } side_t;

  // Compressed plane and its kept tokens
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [6:0]         token_lo;
    logic [6:0]         token_hi;
    logic [SLICE_W-1:0] slice_shift;
  } plane_t;

  typedef struct packed {
    sk_elem_tag_t      tag;
    logic              job_end;
    logic [DATA_W-1:0] data;
  } out_t;

  // Buffer plane beats
  // The data and the plane fields sit in two FIFOs that push and pop together, so neither
  // storage array exceeds the flop limit of the flow.
  side_t                      side_in;
  side_t                      head;
  logic  [        DATA_W-1:0] head_data_word;
  logic                       word_push;
  logic                       word_pop;
  logic                       head_valid;
  logic  [WordCountWidth-1:0] word_count;
  logic  [WordCountWidth-1:0] word_count_next;
  logic                       beat_ready_q;
  // Pushes are limited by the registered space flag, so the FIFOs' own ready is only checked,
  // and the data FIFO's valid and count repeat those of the side FIFO.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       word_in_ready;
  logic                       data_in_ready;
  logic                       data_valid;
  logic  [WordCountWidth-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign side_in = '{
          ctx: beat.plane.ctx,
          format: beat.plane.format,
          token_lo: beat.plane.token_lo,
          token_hi: beat.plane.token_hi,
          lines: beat.plane.lines,
          sop: beat.sop,
          job_end: beat.job_end
      };
  assign word_push = beat.valid && beat_ready_q;
  assign beat.ready = beat_ready_q;

  sk_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(WordDepth)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_push),
      .in_ready (word_in_ready),
      .in_data  (side_in),
      .out_valid(head_valid),
      .out_ready(word_pop),
      .out_data (head),
      .count    (word_count)
  );

  sk_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(WordDepth)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_push),
      .in_ready (data_in_ready),
      .in_data  (beat.data),
      .out_valid(data_valid),
      .out_ready(word_pop),
      .out_data (head_data_word),
      .count    (data_count)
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
  logic [     SLICE_W-1:0] pre_shift     [CONTEXTS];
  logic [  StepsWidth-1:0] pre_steps     [CONTEXTS];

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
        HD_64: begin
          pre_slice_last[c] <= SLICE_W'(1);
          pre_shift[c] <= SLICE_W'(1);
        end
        HD_128: begin
          pre_slice_last[c] <= SLICE_W'(3);
          pre_shift[c] <= SLICE_W'(2);
        end
        default: begin
          pre_slice_last[c] <= SLICE_W'(7);
          pre_shift[c] <= SLICE_W'(3);
        end
      endcase
    end

    // Steps of a compressed plane, P * D / 32
    always_ff @(posedge clk) begin
      pre_steps[c] <= StepsWidth'(page_tokens(ctx.ctx[c].job.page) *
                                  head_dim_elems(ctx.ctx[c].job.head_dim) >> $clog2(SLICE_DIMS));
    end
  end

  // Route compressed planes to the decoder
  // A plane of zero lines arrives as one beat that is not part of the stream, so that beat is
  // dropped and the plane starts empty, which the decoder reports as a decode error. A plane cut
  // short by a kill is padded with zero beats up to its length, so the decoder finishes it.
  // Beats of later planes and the job end wait in the word FIFO until every started plane is out.
  logic                              head_comp;
  logic                              head_more;
  logic                              head_empty;
  logic   [             LINES_W-1:0] feed_left;
  logic                              feed_open;
  logic                              pad;
  logic                              comp_in_valid;
  logic                              comp_in_ready;
  logic   [              DATA_W-1:0] comp_in_data;
  logic                              comp_feed;
  logic                              comp_start;
  logic                              comp_pop;
  logic   [          StepsWidth-1:0] comp_steps;
  plane_t                            plane_in;
  plane_t                            plane_head;
  logic                              plane_room;
  logic                              plane_valid;
  logic                              plane_done;
  logic   [$clog2(PlaneDepth+1)-1:0] plane_count;
  // Starts wait for room in the plane count, so the FIFO's own ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              plane_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_comp = head_valid && !head.job_end && head.format == FMT_COMP && !pre_fp8[head.ctx];
  assign head_more = head_comp && !head.sop;
  assign head_empty = head.lines == '0;
  assign feed_open = feed_left != '0;
  assign plane_room = plane_count < ($clog2(PlaneDepth + 1))'(PlaneDepth);
  assign pad = feed_open && head_valid && !head_more;
  assign comp_start = head_comp && head.sop && !feed_open && plane_room &&
      (head_empty || comp_in_ready);
  assign comp_in_valid = (head_comp && head.sop && !feed_open && plane_room && !head_empty) ||
      (head_more && feed_open) || pad;
  assign comp_in_data = pad ? '0 : head_data_word;
  assign comp_feed = comp_in_valid && comp_in_ready;
  assign comp_pop = (comp_feed && !pad) || (comp_start && head_empty) || (head_more && !feed_open);
  assign comp_steps = pre_steps[head.ctx];
  assign plane_in = '{
          ctx: head.ctx,
          token_lo: head.token_lo,
          token_hi: head.token_hi,
          slice_shift: pre_shift[head.ctx]
      };

  // Count beats the plane still needs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_left <= '0;
    end else if (comp_start) begin
      feed_left <= head_empty ? '0 : head.lines - 1'b1;
    end else if (comp_feed) begin
      feed_left <= feed_left - 1'b1;
    end
  end

  sk_fifo #(
      .WIDTH($bits(plane_t)),
      .DEPTH(PlaneDepth)
  ) u_plane_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (comp_start),
      .in_ready (plane_in_ready),
      .in_data  (plane_in),
      .out_valid(plane_valid),
      .out_ready(plane_done),
      .out_data (plane_head),
      .count    (plane_count)
  );

  logic              step_valid;
  logic              step_ready;
  logic [DATA_W-1:0] step_data;
  logic              step_last;
  logic              comp_error;

  sk_comp_decoder #(
      .WORD_DEPTH (WordDepth),
      .PLANE_DEPTH(PlaneDepth)
  ) u_comp_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (comp_start),
      .start_steps(comp_steps),
      .start_lines(head.lines),
      .in_valid   (comp_in_valid),
      .in_ready   (comp_in_ready),
      .in_data    (comp_in_data),
      .out_valid  (step_valid),
      .out_ready  (step_ready),
      .out_data   (step_data),
      .out_last   (step_last),
      .error      (comp_error)
  );

  // Drop steps outside the token range
  logic [StepsWidth-1:0] step_index;
  logic [StepsWidth-1:0] step_token;
  logic                  step_keep;
  logic                  step_take;
  logic                  step_done;
  logic                  closing;
  logic [     CTX_W-1:0] closing_ctx;

  assign step_token = step_index >> plane_head.slice_shift;
  assign step_keep = step_token >= StepsWidth'(plane_head.token_lo) &&
      step_token < StepsWidth'(plane_head.token_hi);
  assign step_ready = step_valid && (!step_keep || step_take);
  assign step_done = step_valid && step_ready;
  assign plane_done = step_done && step_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_index <= '0;
    end else if (step_done) begin
      step_index <= step_last ? '0 : step_index + 1'b1;
    end
  end

  // Wait for the error pulse
  // The job end waits one cycle after a plane's last step, when the decoder's error pulse for
  // that plane arrives.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closing <= 1'b0;
    end else begin
      closing <= plane_done;
    end
  end

  always_ff @(posedge clk) begin
    if (plane_done) begin
      closing_ctx <= plane_head.ctx;
    end
  end

  // Feed open planes to the sequencer first
  logic                    comp_active;
  logic                    src_valid;
  logic                    src_job_end;
  logic       [ CTX_W-1:0] src_ctx;
  sk_format_e              src_format;
  logic       [DATA_W-1:0] src_data;
  logic                    src_pop;

  assign comp_active = plane_valid || closing;

  always_comb begin
    if (comp_active) begin
      src_valid = step_valid && step_keep;
      src_job_end = 1'b0;
      src_ctx = plane_head.ctx;
      src_format = FMT_BF16;
      src_data = step_data;
    end else begin
      src_valid = head_valid && !head_comp;
      src_job_end = head.job_end;
      src_ctx = head.ctx;
      src_format = head.format;
      src_data = head_data_word;
    end
  end

  assign step_take = comp_active && src_pop;
  assign word_pop  = comp_pop || (!comp_active && src_pop);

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
      cur_ctx = src_ctx;
      cur_lead = pre_lead[src_ctx];
      cur_count = pre_count[src_ctx];
      cur_skip = pre_skip[src_ctx];
      cur_fwd_left = pre_new_rows[src_ctx];
      cur_fwd_row = '0;
      cur_trail = pre_trail[src_ctx];
      cur_pos = pre_first[src_ctx];
      cur_slice = '0;
      cur_slice_last = pre_slice_last[src_ctx];
      cur_fp8 = pre_fp8[src_ctx];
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

  assign head_data = src_valid && !src_job_end;

  // Dequantize FP8 halves, the even slice from the low half of the beat
  assign fp8_half  = cur_slice[0] ? src_data[DATA_W-1:DATA_W/2] : src_data[DATA_W/2-1:0];

  for (genvar e = 0; e < SLICE_DIMS; e++) begin : g_fp8
    sk_fp8_to_bf16 u_dequantize (
        .in_code   (fp8_half[FP8_W*e+:FP8_W]),
        .out_result(fp8_slice[BF16_W*e+:BF16_W])
    );
  end

  // Decoded compressed steps come as BF16, so a compressed plane seen here is on an FP8 slot
  always_comb begin
    case (src_format)
      FMT_BF16: begin
        head_format_ok = !cur_fp8;
        head_done = 1'b1;
        slice_data = src_data;
      end
      FMT_FP8: begin
        head_format_ok = cur_fp8;
        head_done = cur_slice[0];
        slice_data = fp8_slice;
      end
      default: begin
        head_format_ok = 1'b0;
        head_done = 1'b1;
        slice_data = src_data;
      end
    endcase
  end

  // Drop a job after a decode error
  logic [CONTEXTS-1:0] decode_failed;

  // Classify the token
  logic killed;
  logic lead_phase;
  logic range_phase;
  logic trail_phase;
  logic forwarded;
  logic fwd_ready;

  assign killed = cur_drop || ctx.ctx[cur_ctx].kill || decode_failed[cur_ctx];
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
    src_pop = 1'b0;
    format_error = 1'b0;
    if (src_valid || in_job) begin
      if (killed || !(lead_phase || range_phase || trail_phase)) begin
        // Discard data and pass the job end
        if (head_data) begin
          src_pop = 1'b1;
        end else if (src_valid && room) begin
          emit = 1'b1;
          emit_end = 1'b1;
          src_pop = 1'b1;
        end
      end else if (range_phase) begin
        if (src_valid && src_job_end) begin
          // End a truncated stream here
          if (room) begin
            emit = 1'b1;
            emit_end = 1'b1;
            src_pop = 1'b1;
          end
        end else if (head_data && !head_format_ok) begin
          format_error = 1'b1;
        end else if (head_data && room && (!forwarded || fwd_ready)) begin
          emit = 1'b1;
          emit_data = !forwarded;
          emit_fwd = forwarded;
          src_pop = head_done;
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
    end else if (src_valid || in_job) begin
      in_job   <= 1'b1;
      dropping <= killed || format_error;
    end
  end

  always_ff @(posedge clk) begin
    if (src_valid || in_job) begin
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

  // Mark failed contexts until their job end
  // The error pulse comes while the closing cycle still holds the job end back.
  logic             refuse_valid;
  logic [CTX_W-1:0] refuse_ctx;

  assign refuse_valid = format_error || (comp_error && !decode_failed[closing_ctx]);
  assign refuse_ctx   = format_error ? cur_ctx : closing_ctx;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_failed
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        decode_failed[c] <= 1'b0;
      end else if (comp_error && closing_ctx == CTX_W'(c)) begin
        decode_failed[c] <= 1'b1;
      end else if (end_job && cur_ctx == CTX_W'(c)) begin
        decode_failed[c] <= 1'b0;
      end
    end
  end

  // Report a format or decode error once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.valid <= 1'b0;
    end else begin
      ev.valid <= refuse_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (refuse_valid) begin
      ev.job <= ctx.ctx[refuse_ctx].job.job;
      ev.status <= format_error ? ST_FORMAT : ST_DECODE;
    end
  end

  assign ev.kind = EV_ERROR;
  assign ev.data = '0;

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
