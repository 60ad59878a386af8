// Append of new K and V rows

module sk_append_copy_rows
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic             [      ADDR_W-1:0] kv_base,
    input  logic             [             5:0] frame_shift,
    input  sk_ctx_t                             ctx_state   [CONTEXTS],
    output logic             [    CONTEXTS-1:0] append_busy,
    output logic             [    CONTEXTS-1:0] fwd_ready,
           sk_rd_if.client                      new_rd,
           sk_xlat_if.client                    xlat,
           sk_wr_if.client                      wr_append,
    output logic                                fill_enable [       2],
    output logic             [       CTX_W-1:0] fill_ctx,
    output logic             [TILE_TOKEN_W-1:0] fill_row,
    output logic             [     SLICE_W-1:0] fill_slice,
    output logic             [      DATA_W-1:0] fill_data,
    output logic                                copy_request[       2],
    output logic             [       CTX_W-1:0] copy_ctx,
    output logic             [TILE_TOKEN_W-1:0] copy_row,
    output logic             [     SLICE_W-1:0] copy_slice,
    input  logic                                copy_grant  [       2],
    input  logic             [      DATA_W-1:0] copy_data   [       2],
    output logic                                ev_valid,
    output logic             [       JOB_W-1:0] ev_job,
    output sk_event_e                           ev_kind,
    output sk_status_e                          ev_status,
    input  logic                                ev_taken
);

  localparam int PageBeats = 4096 / BEAT_BYTES;
  localparam int SegmentBeatsWidth = 8;
  localparam int BurstDepth = 4;
  localparam int BurstCountWidth = $clog2(BurstDepth + 1);
  localparam int XlatDepth = 4;
  localparam int Slots = 2;

  if (MAX_HEAD_DIM != 64 && MAX_HEAD_DIM != 128 && MAX_HEAD_DIM != 256) begin : g_dim_check
    $error("sk_append_copy_rows MAX_HEAD_DIM must be 64, 128 or 256");
  end

  // Queue new jobs with rows
  logic [          CONTEXTS-1:0] valid_q;
  logic [          CONTEXTS-1:0] arrive;
  logic                          queue_push;
  logic [             CTX_W-1:0] queue_ctx_in;
  logic                          queue_valid;
  logic [             CTX_W-1:0] queue_ctx;
  logic                          queue_pop;
  // One entry per context suffices because a busy append keeps its context from dispatch.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          queue_in_ready;
  logic [$clog2(CONTEXTS+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        valid_q[c] <= ctx_state[c].valid;
      end
    end
  end

  always_comb begin
    queue_push   = 1'b0;
    queue_ctx_in = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      arrive[c] = ctx_state[c].valid && !valid_q[c] && ctx_state[c].job.new_rows != '0;
      if (arrive[c] && !queue_push) begin
        queue_push   = 1'b1;
        queue_ctx_in = CTX_W'(c);
      end
    end
  end

  sk_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_in_ready),
      .in_data  (queue_ctx_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_ctx),
      .count    (queue_count)
  );

  // Hold the job
  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_SETUP,
    JOB_RUN,
    JOB_REPORT
  } job_state_e;

  job_state_e             job_state;
  logic       [CTX_W-1:0] job_ctx;
  // Only the append fields of the context snapshot are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  sk_job_t                job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [      1:0] row_shift;
  logic       [      1:0] beat_shift;
  logic       [      2:0] page_shift;
  logic       [      5:0] page_row;
  logic       [      4:0] rows_total;
  logic       [      4:0] rows_first;
  logic                   two_blocks;
  logic                   stop;
  logic                   killed;
  logic                   failed;
  sk_status_e             fail_status;
  logic                   cut_short;
  logic                   finished;
  logic                   done_load;

  assign job = ctx_state[job_ctx].job;
  assign queue_pop = queue_valid && job_state == JOB_IDLE;

  // Stop on error or kill
  // A release alone does not stop the append, because the attention can finish first. The kill
  // is kept per context from the job's arrival, because a killed job can be released, and its
  // kill dropped, while it still waits behind the other context's append.
  logic [CONTEXTS-1:0] kill_seen;

  assign killed = kill_seen[job_ctx] || ctx_state[job_ctx].kill;
  assign stop   = job_state == JOB_RUN && (failed || killed);

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_kill
    always_ff @(posedge clk) begin
      if (!rst_n || arrive[c]) begin
        kill_seen[c] <= 1'b0;
      end else if (ctx_state[c].kill) begin
        kill_seen[c] <= 1'b1;
      end
    end
  end

  // Register the job geometry
  logic [6:0] page_room;
  logic [1:0] row_shift_next;
  logic [2:0] page_shift_next;
  logic [5:0] setup_page_row;
  logic [6:0] setup_room;
  logic       setup_straddle;

  assign setup_page_row = job.qpos0[5:0] & ~(6'h3F << page_shift_next);
  assign setup_room = (7'd1 << page_shift_next) - {1'b0, setup_page_row};
  assign setup_straddle = {2'b0, job.new_rows} > setup_room;

  always_comb begin
    case (job.head_dim)
      HD_64:   row_shift_next = 2'd1;
      HD_128:  row_shift_next = 2'd2;
      default: row_shift_next = 2'd3;
    endcase
    case (job.page)
      PG_16:   page_shift_next = 3'd4;
      PG_32:   page_shift_next = 3'd5;
      default: page_shift_next = 3'd6;
    endcase
  end

  assign page_room = (7'd1 << page_shift) - 7'(page_row);

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      job_ctx <= queue_ctx;
    end
    if (job_state == JOB_SETUP) begin
      row_shift  <= row_shift_next;
      beat_shift <= row_shift_next - 2'(job.fp8);
      page_shift <= page_shift_next;
      page_row   <= setup_page_row;
      rows_total <= job.new_rows;
    end
  end

  assign two_blocks = 7'(rows_total) > page_room;
  assign rows_first = two_blocks ? 5'(page_room) : rows_total;

  // Read K rows, then V rows, into the forward buffer
  logic [SLICE_W-1:0] slice_last;
  logic [SLICE_W-1:0] beat_mask;
  logic               fill_done;
  logic               read_error;
  logic               reads_idle;
  logic               read_failed;

  assign slice_last = SLICE_W'((1 << row_shift) - 1);
  assign beat_mask  = SLICE_W'((1 << beat_shift) - 1);

  sk_append_copy_fill u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .setup         (job_state == JOB_SETUP),
      .ctx           (job_ctx),
      .new_addr      (job.new_addr),
      .new_rows      (job.new_rows),
      .row_shift_next(row_shift_next),
      .rows_total    (rows_total),
      .slice_last    (slice_last),
      .stop          (stop),
      .fp8           (job.fp8),
      .k_inv_scale   (job.k_inv_scale),
      .v_inv_scale   (job.v_inv_scale),
      .new_rd        (new_rd),
      .fill_enable   (fill_enable),
      .fill_row      (fill_row),
      .fill_slice    (fill_slice),
      .fill_data     (fill_data),
      .fill_done     (fill_done),
      .read_error    (read_error),
      .reads_idle    (reads_idle)
  );

  assign fill_ctx = job_ctx;

  // Offer forwarded rows until release
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ready
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fwd_ready[c] <= 1'b0;
      end else if (!ctx_state[c].valid || (job_state == JOB_SETUP && job_ctx == CTX_W'(c))) begin
        fwd_ready[c] <= 1'b0;
      end else if (job_state == JOB_RUN && job_ctx == CTX_W'(c) && fill_done && !read_failed) begin
        fwd_ready[c] <= 1'b1;
      end
    end
  end

  // Declare write offers early
  logic                           aw_offer;
  logic                           aw_next_slot;
  logic                           aw_slot;
  logic                           aw_take_index;
  logic                           aw_ends_slot;

  // Translate the pages
  // Slot 0 holds the page of qpos0 and slot 1 the next page when the rows straddle.
  logic [              Slots-1:0] need_request;
  logic [              Slots-1:0] held;
  logic [              Slots-1:0] issued;
  logic [              Slots-1:0] done_issuing;
  logic [              Slots-1:0] frame_ready;
  logic [              Slots-1:0] frame_pending;
  logic [            EPOCH_W-1:0] slot_epoch       [Slots];
  logic [             PAGE_W-1:0] slot_page        [Slots];
  logic [             ADDR_W-1:0] frame_base       [Slots];
  logic [    BurstCountWidth-1:0] slot_writes      [Slots] [2];
  logic [              Slots-1:0] take;
  logic [              Slots-1:0] offered_all;
  logic [              Slots-1:0] split;
  logic [              Slots-1:0] aside;
  logic [            EPOCH_W-1:0] aside_epoch      [Slots];
  logic [              Slots-1:0] aside_want;
  logic                           release_aside;
  logic                           xlat_take;
  logic                           xlat_slot_in;
  // Responses arrive only for tracked requests, which the checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           xlat_track_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           xlat_slot;
  logic [$clog2(XlatDepth+1)-1:0] xlat_count;
  logic                           request_slot;
  logic                           request_any;
  logic [              Slots-1:0] release_want;
  logic [              Slots-1:0] stale;
  logic                           release_slot;
  logic                           release_now;
  logic                           entry_usable;
  logic                           format_ok;
  // The tracker is sized for every request a job can have open, so its ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           xlat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign xlat_take = xlat.req_valid && xlat.req_ready;
  assign request_any = |need_request && !stop && xlat_count < ($clog2(
      XlatDepth + 1
  ))'(XlatDepth - 1);
  assign request_slot = !need_request[0];

  sk_fifo #(
      .WIDTH(1),
      .DEPTH(XlatDepth)
  ) u_xlat_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (xlat_take),
      .in_ready (xlat_in_ready),
      .in_data  (xlat_slot_in),
      .out_valid(xlat_track_valid),
      .out_ready(xlat.rsp_valid),
      .out_data (xlat_slot),
      .count    (xlat_count)
  );

  // Offer one lookup at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xlat.req_valid <= 1'b0;
    end else if (!xlat.req_valid || xlat_take) begin
      xlat.req_valid <= request_any;
    end
  end

  always_ff @(posedge clk) begin
    if (!xlat.req_valid || xlat_take) begin
      xlat_slot_in   <= request_slot;
      xlat.req_block <= BLOCK_W'(job.qpos0 >> page_shift) + BLOCK_W'(request_slot);
    end
  end

  assign xlat.req_seq = job.seq_id;
  assign xlat.req_layer = job.layer;
  assign xlat.req_kv_head = job.kv_head;
  assign xlat.req_bt_addr = job.bt_addr;

  // Check the entry format against the slot
  assign format_ok = xlat.rsp_entry.format == (job.fp8 ? FMT_FP8 : FMT_BF16);
  assign entry_usable = !xlat.rsp_invalid && !xlat.rsp_bus_error;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic response_here;
    logic offer_here;
    logic release_here;
    logic aside_release_here;
    logic offer_pending;
    logic aside_offer_pending;

    assign response_here = xlat.rsp_valid && xlat_slot == 1'(s);
    assign offer_here = (!xlat.req_valid || xlat_take) && request_any && request_slot == 1'(s);
    assign release_here = release_now && !release_aside && release_slot == 1'(s);
    assign aside_release_here = release_now && release_aside && release_slot == 1'(s);
    assign stale[s] = held[s] && !issued[s] && slot_epoch[s] != xlat.epoch;
    assign offer_pending = wr_append.aw_valid && aw_slot == 1'(s) && aw_take_index == take[s];
    assign aside_offer_pending = wr_append.aw_valid && aw_slot == 1'(s) && aw_take_index != take[s];

    // Set old translations aside at the flip
    // A used translation whose page still has bursts to offer issues nothing after the flip. Its
    // writes keep their take index, so their responses release only that translation, while the
    // slot looks the page up again for the remaining bursts.
    assign split[s] = held[s] && frame_ready[s] && issued[s] && !offered_all[s] && !aside[s] &&
        !stop && slot_epoch[s] != xlat.epoch;

    // Release after the last write response, or unused when stale or stopped
    assign release_want[s] = held[s] && !frame_pending[s] &&
        ((issued[s] && done_issuing[s] && slot_writes[s][take[s]] == '0 && !offer_pending) ||
         (!issued[s] && (stop || stale[s])));
    assign aside_want[s] = aside[s] && slot_writes[s][!take[s]] == '0 && !aside_offer_pending;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        need_request[s] <= 1'b0;
        held[s] <= 1'b0;
        issued[s] <= 1'b0;
        frame_ready[s] <= 1'b0;
        frame_pending[s] <= 1'b0;
      end else if (job_state == JOB_SETUP) begin
        need_request[s] <= (s == 0) || setup_straddle;
        held[s] <= 1'b0;
        issued[s] <= 1'b0;
        frame_ready[s] <= 1'b0;
        frame_pending[s] <= 1'b0;
      end else begin
        if (offer_here) begin
          need_request[s] <= 1'b0;
        end else if ((release_here && stale[s] && !stop) || split[s]) begin
          need_request[s] <= 1'b1;
        end else if (stop) begin
          need_request[s] <= 1'b0;
        end
        if (response_here && entry_usable) begin
          held[s] <= 1'b1;
          frame_pending[s] <= 1'b1;
        end else if (release_here || split[s]) begin
          held[s] <= 1'b0;
        end
        if (frame_pending[s]) begin
          frame_pending[s] <= 1'b0;
          frame_ready[s]   <= 1'b1;
        end else if (release_here || split[s]) begin
          frame_ready[s] <= 1'b0;
        end
        if (aw_offer && aw_next_slot == 1'(s)) begin
          issued[s] <= 1'b1;
        end else if (split[s]) begin
          issued[s] <= 1'b0;
        end
      end
    end

    // Track set-aside translations
    always_ff @(posedge clk) begin
      if (!rst_n || job_state == JOB_SETUP) begin
        take[s] <= 1'b0;
        aside[s] <= 1'b0;
        offered_all[s] <= 1'b0;
      end else begin
        if (split[s]) begin
          take[s]  <= !take[s];
          aside[s] <= 1'b1;
        end else if (aside_release_here) begin
          aside[s] <= 1'b0;
        end
        if (aw_offer && aw_next_slot == 1'(s) && aw_ends_slot) begin
          offered_all[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (split[s]) begin
        aside_epoch[s] <= slot_epoch[s];
      end
    end

    always_ff @(posedge clk) begin
      if (response_here) begin
        slot_epoch[s] <= xlat.rsp_epoch;
        slot_page[s]  <= xlat.rsp_entry.page;
      end
      if (frame_pending[s]) begin
        frame_base[s] <= kv_base + (ADDR_W'(slot_page[s]) << frame_shift);
      end
    end
  end

  // Release one per cycle, set-aside translations first, slot 0 first
  assign release_aside = |aside_want;
  assign release_now   = (|release_want || release_aside) && !xlat.release_valid;
  assign release_slot  = release_aside ? !aside_want[0] : !release_want[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xlat.release_valid <= 1'b0;
    end else begin
      xlat.release_valid <= release_now;
    end
  end

  always_ff @(posedge clk) begin
    if (release_now) begin
      xlat.release_epoch <= release_aside ? aside_epoch[release_slot] : slot_epoch[release_slot];
    end
  end

  // Walk segments slot 0 K, slot 0 V, slot 1 K, slot 1 V
  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_SETUP,
    WRITE_BURST,
    WRITE_END
  } write_state_e;

  write_state_e                         write_state;
  logic         [                  1:0] segment;
  logic                                 segment_slot;
  logic                                 segment_plane;
  logic                                 segment_last;
  logic         [           ADDR_W-1:0] segment_addr;
  logic         [SegmentBeatsWidth-1:0] segment_left;
  logic         [SegmentBeatsWidth-1:0] segment_beat;
  logic         [     TILE_TOKEN_W-1:0] segment_row;
  logic         [                  4:0] segment_rows;
  logic         [           ADDR_W-1:0] segment_offset;
  logic                                 aw_take;
  logic                                 aw_free;
  logic                                 aw_last_of_slot;
  logic         [          BEATS_W-1:0] burst_beats;
  logic         [          BEATS_W-1:0] to_boundary;
  logic         [  BurstCountWidth-1:0] bursts_open;
  logic                                 slot_usable;
  logic                                 segment_start;
  logic                                 segment_open;

  assign segment_slot = segment[1];
  assign segment_plane = segment[0];
  assign segment_last = segment_plane && (segment_slot || !two_blocks);
  assign segment_rows = segment_slot ? rows_total - rows_first : rows_first;
  assign segment_row = segment_slot ? TILE_TOKEN_W'(rows_first) : '0;
  assign segment_offset = (segment_plane ? ADDR_W'(1) << (frame_shift - 6'd1) : '0) |
      ((segment_slot ? '0 : ADDR_W'(page_row)) << (4'(beat_shift) + 4'd6));

  assign aw_take = wr_append.aw_valid && wr_append.aw_ready;
  assign aw_free = !wr_append.aw_valid || aw_take;
  assign segment_start = write_state == WRITE_SETUP && held[segment_slot] &&
      frame_ready[segment_slot];
  assign slot_usable = held[segment_slot] && frame_ready[segment_slot] &&
      slot_epoch[segment_slot] == xlat.epoch;
  assign to_boundary = BEATS_W'(PageBeats) - BEATS_W'(segment_addr[11:LINE_SHIFT]);
  assign burst_beats = (segment_left < SegmentBeatsWidth'(to_boundary)) ?
      BEATS_W'(segment_left) : to_boundary;
  assign aw_offer = write_state == WRITE_BURST && !stop && aw_free && slot_usable &&
      bursts_open < BurstCountWidth'(BurstDepth);
  assign aw_next_slot = segment_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_state <= WRITE_IDLE;
    end else if (job_state == JOB_SETUP) begin
      write_state <= WRITE_IDLE;
    end else begin
      case (write_state)
        WRITE_IDLE: begin
          if (stop) begin
            write_state <= WRITE_END;
          end else if (job_state == JOB_RUN && fill_done) begin
            write_state <= WRITE_SETUP;
          end
        end
        WRITE_SETUP: begin
          if (stop) begin
            write_state <= WRITE_END;
          end else if (segment_start) begin
            write_state <= WRITE_BURST;
          end
        end
        WRITE_BURST: begin
          if (stop) begin
            write_state <= WRITE_END;
          end else if (!held[segment_slot]) begin
            write_state <= WRITE_SETUP;
          end else if (aw_offer && segment_left == SegmentBeatsWidth'(burst_beats)) begin
            write_state <= segment_last ? WRITE_END : WRITE_SETUP;
          end
        end
        default: write_state <= WRITE_END;
      endcase
    end
  end

  // Step the segment address
  // A segment cut by the flip resumes in the new frame after the beats already offered.
  always_ff @(posedge clk) begin
    if (!rst_n || job_state == JOB_SETUP) begin
      segment_open <= 1'b0;
    end else if (segment_start) begin
      segment_open <= 1'b1;
    end else if (aw_offer && segment_left == SegmentBeatsWidth'(burst_beats)) begin
      segment_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_state == JOB_SETUP) begin
      segment <= '0;
    end else if (segment_start && segment_open) begin
      segment_addr <= frame_base[segment_slot] + segment_offset +
          ADDR_W'({segment_beat, LINE_SHIFT'(0)});
    end else if (segment_start) begin
      segment_addr <= frame_base[segment_slot] + segment_offset;
      segment_left <= SegmentBeatsWidth'(segment_rows) << beat_shift;
      segment_beat <= '0;
    end else if (aw_offer) begin
      segment_addr <= segment_addr + ADDR_W'({burst_beats, LINE_SHIFT'(0)});
      segment_left <= segment_left - SegmentBeatsWidth'(burst_beats);
      segment_beat <= segment_beat + SegmentBeatsWidth'(burst_beats);
      if (segment_left == SegmentBeatsWidth'(burst_beats) && !segment_last) begin
        segment <= segment + 1'b1;
      end
    end
  end

  // Offer write bursts
  typedef struct packed {
    logic                    plane;
    logic [TILE_TOKEN_W-1:0] row;
    logic [SLICE_W-1:0]      slice;
    logic [BEATS_W-1:0]      beats;
  } burst_t;

  burst_t aw_burst;

  assign aw_ends_slot = segment_left == SegmentBeatsWidth'(burst_beats) && segment_plane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_append.aw_valid <= 1'b0;
    end else if (aw_offer) begin
      wr_append.aw_valid <= 1'b1;
    end else if (aw_take) begin
      wr_append.aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_offer) begin
      wr_append.aw_addr <= segment_addr;
      wr_append.aw_beats <= burst_beats;
      aw_slot <= segment_slot;
      aw_take_index <= take[segment_slot];
      aw_last_of_slot <= aw_ends_slot;
      aw_burst.plane <= segment_plane;
      aw_burst.row <= segment_row + TILE_TOKEN_W'(segment_beat >> beat_shift);
      aw_burst.slice <= (SLICE_W'(segment_beat) & beat_mask) << job.fp8;
      aw_burst.beats <= burst_beats;
    end
  end

  // Close a slot at its last burst or a stop
  for (genvar s = 0; s < Slots; s++) begin : g_issue
    always_ff @(posedge clk) begin
      if (!rst_n || job_state == JOB_SETUP) begin
        done_issuing[s] <= 1'b0;
      end else if (stop || (aw_take && aw_slot == 1'(s) && aw_last_of_slot)) begin
        done_issuing[s] <= 1'b1;
      end
    end
  end

  // Count write responses in order, per slot and take
  logic                       b_slot;
  logic                       b_take_index;
  // Offers wait for an open burst below the depth, so the tracker never fills. Write
  // responses arrive only for tracked bursts, which the checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       b_track_valid;
  logic                       b_in_ready;
  logic [BurstCountWidth-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(2),
      .DEPTH(BurstDepth)
  ) u_b_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (b_in_ready),
      .in_data  ({aw_slot, aw_take_index}),
      .out_valid(b_track_valid),
      .out_ready(wr_append.b_valid),
      .out_data ({b_slot, b_take_index}),
      .count    (b_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_open <= '0;
    end else begin
      bursts_open <= bursts_open + BurstCountWidth'(aw_offer) - BurstCountWidth'(wr_append.b_valid);
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_writes
    for (genvar t = 0; t < 2; t++) begin : g_take
      logic write_taken;
      logic write_answered;

      assign write_taken = aw_take && aw_slot == 1'(s) && aw_take_index == 1'(t);
      assign write_answered = wr_append.b_valid && b_slot == 1'(s) && b_take_index == 1'(t);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          slot_writes[s][t] <= '0;
        end else begin
          slot_writes[s][t] <= slot_writes[s][t] + BurstCountWidth'(write_taken) -
              BurstCountWidth'(write_answered);
        end
      end
    end
  end

  // Read write data from the forward buffer
  logic w_idle;

  sk_append_copy_wdata u_wdata (
      .clk         (clk),
      .rst_n       (rst_n),
      .burst_push  (aw_take),
      .burst_plane (aw_burst.plane),
      .burst_row   (aw_burst.row),
      .burst_slice (aw_burst.slice),
      .burst_beats (aw_burst.beats),
      .slice_last  (slice_last),
      .fp8         (job.fp8),
      .copy_request(copy_request),
      .copy_row    (copy_row),
      .copy_slice  (copy_slice),
      .copy_grant  (copy_grant),
      .copy_data   (copy_data),
      .w_valid     (wr_append.w_valid),
      .w_ready     (wr_append.w_ready),
      .w_data      (wr_append.w_data),
      .w_last      (wr_append.w_last),
      .idle        (w_idle)
  );

  assign copy_ctx = job_ctx;
  assign wr_append.w_strb = '1;

  // Keep the first error
  always_ff @(posedge clk) begin
    if (!rst_n || job_state == JOB_SETUP) begin
      failed <= 1'b0;
      read_failed <= 1'b0;
      fail_status <= ST_SUCCESS;
      cut_short <= 1'b0;
    end else if (job_state == JOB_RUN) begin
      if (read_error) begin
        read_failed <= 1'b1;
      end
      if (!failed) begin
        if (read_error) begin
          failed <= 1'b1;
          fail_status <= ST_BUS;
        end else if (xlat.rsp_valid && xlat.rsp_bus_error) begin
          failed <= 1'b1;
          fail_status <= ST_BUS;
        end else if (xlat.rsp_valid && xlat.rsp_invalid) begin
          failed <= 1'b1;
          fail_status <= ST_INVALID_XLAT;
        end else if (xlat.rsp_valid && !format_ok) begin
          failed <= 1'b1;
          fail_status <= ST_FORMAT;
        end else if (wr_append.b_valid && wr_append.b_error) begin
          failed <= 1'b1;
          fail_status <= ST_BUS;
        end
      end
      if (killed && write_state != WRITE_END) begin
        cut_short <= 1'b1;
      end
    end
  end

  // Wait until everything has returned
  assign finished = job_state == JOB_RUN && write_state == WRITE_END && reads_idle &&
      !xlat.req_valid && xlat_count == '0 && held == '0 && aside == '0 && !wr_append.aw_valid &&
      bursts_open == '0 && w_idle && !xlat.release_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state <= JOB_IDLE;
    end else begin
      case (job_state)
        JOB_IDLE:  if (queue_pop) job_state <= JOB_SETUP;
        JOB_SETUP: job_state <= JOB_RUN;
        JOB_RUN:   if (finished) job_state <= JOB_REPORT;
        default:   if (done_load) job_state <= JOB_IDLE;
      endcase
    end
  end

  // Hold busy until the completion event
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_busy
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        append_busy[c] <= 1'b0;
      end else if (arrive[c]) begin
        append_busy[c] <= 1'b1;
      end else if (done_load && job_ctx == CTX_W'(c)) begin
        append_busy[c] <= 1'b0;
      end
    end
  end

  // Report the error at once, then completion
  logic error_sent;
  logic error_due;
  logic ev_free;

  assign error_due = failed && !error_sent;
  assign ev_free   = !ev_valid || ev_taken;
  assign done_load = job_state == JOB_REPORT && !error_due && ev_free;

  always_ff @(posedge clk) begin
    if (!rst_n || job_state == JOB_SETUP) begin
      error_sent <= 1'b0;
    end else if (error_due && ev_free) begin
      error_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
    end else if (ev_free) begin
      ev_valid <= error_due || job_state == JOB_REPORT;
    end
  end

  always_ff @(posedge clk) begin
    if (ev_free) begin
      ev_job <= job.job;
      if (error_due) begin
        ev_kind   <= EV_ERROR;
        ev_status <= fail_status;
      end else begin
        ev_kind   <= EV_APPEND_DONE;
        ev_status <= failed ? fail_status : cut_short ? ST_ABORTED : ST_SUCCESS;
      end
    end
  end

endmodule
