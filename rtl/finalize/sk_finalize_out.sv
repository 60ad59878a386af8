// Finalize output and LSE writes

module sk_finalize_out
  import sk_pkg::*;
  import sk_finalize_pkg::*;
#(
    parameter int LANES = 512,
    localparam int FillWidth = $clog2(ROW_BEATS_MAX + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  job_valid,
    output logic                                  job_ready,
    input  final_job_t                            job,
    input  logic                  [     JOBS-1:0] job_kill,
    input  logic                                  filled_valid,
    input  logic                  [FillWidth-1:0] filled_beats,
    output logic                                  buffer_read,
    output logic                  [ BUFFER_W-1:0] buffer_address,
    input  logic                  [   DATA_W-1:0] buffer_data,
    output logic                                  drained,
           sk_wr_if.cancel_client                 wr,
           sk_event_if.source                     ev
);

  localparam int RowsPar = LANES / 64;
  localparam int JobDepth = 2;
  localparam int BurstDepth = 4;
  localparam int BeatDepth = 4;
  localparam int ResponseDepth = 16;
  localparam int EventDepth = 4;
  localparam int PageBits = 12;
  localparam int PageBeats = 1 << (PageBits - LINE_SHIFT);
  localparam int BeatCountWidth = $clog2(BeatDepth + 1);
  localparam int LseShift = $clog2(LSE_PER_BEAT);
  localparam int QueuedJobsWidth = $clog2(ResponseDepth + 1);
  localparam int HeldWidth = 3;
  localparam int OfferedWidth = $clog2(ResponseDepth + 1);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_PLAN,
    SEQ_ISSUE
  } seq_state_e;

  // Burst as the data side needs it
  typedef struct packed {
    logic [BEATS_W-1:0]    beats;
    logic                  drop;
    logic                  lse;
    logic [ROWS_W-1:0]     rows;
    logic [LSE_BEAT_W-1:0] lse_first;
  } burst_t;

  // Burst as the response side needs it
  typedef struct packed {
    logic job_last;
    logic empty;
  } response_t;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [MAX_ROWS-1:0] masked;
  } event_t;

  logic                                     job_head_valid;
  logic                                     job_pop;
  // The writer has no use for the context
  /* verilator lint_off UNUSEDSIGNAL */
  final_job_t                               head;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_state_e                               state;
  logic                                     region_lse;
  logic       [                 ADDR_W-1:0] address;
  logic       [        ADDR_W-PageBits-1:0] next_page;
  logic       [         REGION_BEATS_W-1:0] remaining;
  logic       [                BEATS_W-1:0] burst_beats;
  logic                                     region_end;
  logic       [             LSE_BEAT_W-1:0] lse_first;
  logic       [         BUFFER_COUNT_W-1:0] unclaimed;
  logic                                     aw_free;
  logic                                     issue;
  logic                                     take_job;
  logic                                     first_burst;
  logic                                     hand_off;
  logic                                     killed_late;
  logic       [              HeldWidth-1:0] held;
  logic       [              HeldWidth-1:0] credits;
  logic       [              HeldWidth-1:0] dropped_open;
  logic                                     head_error;
  logic       [        QueuedJobsWidth-1:0] queued_jobs;
  logic                                     response_push;
  logic       [                 ROWS_W-1:0] rows_rounded;
  logic       [         REGION_BEATS_W-1:0] lse_beats;
  logic       [         REGION_BEATS_W-1:0] out_beats;
  logic                                     burst_in_ready;
  logic                                     response_in_ready;
  logic                                     event_in_ready;
  burst_t                                   burst_in;
  response_t                                response_in;

  // Queues are guarded by their own ready, or cannot fill (beats by credit, responses by the
  // bursts they answer), so counts and some readies are only for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [     $clog2(JobDepth+1)-1:0] job_count;
  logic       [   $clog2(BurstDepth+1)-1:0] burst_count;
  logic       [$clog2(ResponseDepth+1)-1:0] response_count;
  logic       [$clog2(ResponseDepth+1)-1:0] error_count;
  logic       [   $clog2(EventDepth+1)-1:0] event_count;
  logic                                     out_in_ready;
  logic                                     error_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue jobs from the row stage
  sk_fifo #(
      .WIDTH($bits(final_job_t)),
      .DEPTH(JobDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_valid),
      .in_ready (job_ready),
      .in_data  (job),
      .out_valid(job_head_valid),
      .out_ready(job_pop),
      .out_data (head),
      .count    (job_count)
  );

  assign rows_rounded = head.rows + ROWS_W'(LSE_PER_BEAT - 1);
  assign lse_beats = REGION_BEATS_W'(rows_rounded >> LseShift);
  assign out_beats = REGION_BEATS_W'(head.rows) << slice_shift(head.head_dim);

  // Take the next job, which only queues its event when killed
  assign take_job = state == SEQ_IDLE && job_head_valid && event_in_ready &&
      (!head.killed || response_in_ready);
  assign job_pop = (take_job && head.killed) || (issue && region_end && !region_lse);

  // Split each region at 64 beats and 4 KiB
  // Groups of more than a quarter of the buffer also end a burst, so that a burst never waits
  // for the next group while that group waits for buffer space.
  logic [       BEATS_W-1:0] page_left;
  logic                      cut_groups;
  logic [       BEATS_W-1:0] group_size;
  logic [REGION_BEATS_W-1:0] region_offset;
  logic [       BEATS_W-1:0] group_left;
  logic [       BEATS_W-1:0] burst_limit;

  assign page_left = BEATS_W'(PageBeats) - BEATS_W'(address[PageBits-1:LINE_SHIFT]);
  assign group_left = group_size - BEATS_W'(region_offset & REGION_BEATS_W'(group_size - 1'b1));
  assign burst_limit = (cut_groups && !region_lse && group_left < page_left) ? group_left :
      page_left;
  assign aw_free = !wr.aw_valid || wr.aw_ready;
  assign issue = state == SEQ_ISSUE && unclaimed >= BUFFER_COUNT_W'(burst_beats) &&
      (aw_free || killed_late) && burst_in_ready && response_in_ready &&
      (!first_burst || (held == '0 && credits == '0 && dropped_open == '0));
  assign hand_off = issue && !killed_late;

  // Stop a job killed after hand-off, or whose own write came back with an error
  // Bursts already offered still get all their beats. Later bursts only drain their beats from
  // the buffer, and the last one queues the event behind the responses still due.
  always_ff @(posedge clk) begin
    if (!rst_n || take_job) begin
      killed_late <= 1'b0;
    end else if (state != SEQ_IDLE && (job_kill[head.job] || head_error)) begin
      killed_late <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
    end else begin
      case (state)
        SEQ_IDLE: begin
          if (take_job && !head.killed) begin
            state <= SEQ_PLAN;
          end
        end
        SEQ_PLAN: begin
          state <= SEQ_ISSUE;
        end
        default: begin
          if (issue) begin
            state <= (region_end && !region_lse) ? SEQ_IDLE : SEQ_PLAN;
          end
        end
      endcase
    end
  end

  // Hold back the first burst of a job until no address, credit or dropped beat of the job before
  // is left. Every address the arbiter holds then belongs to one job, so a cancel never drops
  // another job's burst, and no offer of the new job can pass beats that wait for their discard.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_burst <= 1'b0;
    end else if (take_job) begin
      first_burst <= 1'b1;
    end else if (issue) begin
      first_burst <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_job) begin
      group_size <= BEATS_W'(RowsPar) << slice_shift(head.head_dim);
      cut_groups <= (RowsPar << slice_shift(head.head_dim)) > BUFFER_BEATS / 4;
    end
  end

  always_ff @(posedge clk) begin
    if (take_job) begin
      region_lse <= 1'b1;
      address <= head.lse_addr;
      remaining <= lse_beats;
      lse_first <= '0;
    end else if (state == SEQ_PLAN) begin
      if (remaining <= REGION_BEATS_W'(burst_limit)) begin
        burst_beats <= BEATS_W'(remaining);
        region_end  <= 1'b1;
      end else begin
        burst_beats <= burst_limit;
        region_end  <= 1'b0;
      end
      next_page <= address[ADDR_W-1:PageBits] + 1'b1;
    end else if (issue) begin
      if (region_end && region_lse) begin
        region_lse <= 1'b0;
        address <= head.out_addr;
        remaining <= out_beats;
        region_offset <= '0;
      end else begin
        region_offset <= region_offset + REGION_BEATS_W'(burst_beats);
        address[PageBits-1:0] <= address[PageBits-1:0] + (PageBits'(burst_beats) << LINE_SHIFT);
        if (burst_beats == page_left) begin
          address[ADDR_W-1:PageBits] <= next_page;
        end
        remaining <= remaining - REGION_BEATS_W'(burst_beats);
      end
      lse_first <= lse_first + LSE_BEAT_W'(burst_beats);
    end
  end

  // Offer the address once the burst's beats are in the buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.aw_valid <= 1'b0;
    end else if (hand_off) begin
      wr.aw_valid <= 1'b1;
    end else if (wr.aw_ready) begin
      wr.aw_valid <= 1'b0;
    end
  end

  // Load the address only for a burst handed over, because a killed job's bursts keep issuing
  // while its last address may still wait for aw_ready.
  always_ff @(posedge clk) begin
    if (hand_off) begin
      wr.aw_addr  <= address;
      wr.aw_beats <= burst_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unclaimed <= '0;
    end else begin
      unclaimed <= unclaimed + (filled_valid ? BUFFER_COUNT_W'(filled_beats) : '0) -
          (issue ? BUFFER_COUNT_W'(burst_beats) : '0);
    end
  end

  // Queue bursts for the data and response sides
  always_comb begin
    burst_in.beats = burst_beats;
    burst_in.drop = killed_late;
    burst_in.lse = region_lse;
    burst_in.rows = head.rows;
    burst_in.lse_first = lse_first;
    response_in.job_last = take_job || (region_end && !region_lse);
    response_in.empty = take_job || killed_late;
  end

  assign response_push = (issue && (!killed_late || response_in.job_last)) ||
      (take_job && head.killed);

  logic   burst_valid;
  logic   burst_pop;
  burst_t burst;

  sk_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BurstDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (burst_in_ready),
      .in_data  (burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst),
      .count    (burst_count)
  );

  // Read beats from the buffer in order
  logic [       BEATS_W-1:0] beat;
  logic [      BUFFER_W-1:0] read_pointer;
  logic                      beat_last;
  logic [        STRB_W-1:0] beat_strobe;
  logic [        ROWS_W-1:0] lse_rows_left;
  logic                      read_pending;
  logic                      pending_last;
  logic [        STRB_W-1:0] pending_strobe;
  logic [BeatCountWidth-1:0] out_count;
  logic                      out_valid;
  logic                      out_take;
  logic                      discard;

  assign beat_last = beat == burst.beats - 1'b1;
  assign buffer_read = burst_valid &&
      (burst.drop || out_count + BeatCountWidth'(read_pending) < BeatCountWidth'(BeatDepth));
  assign buffer_address = read_pointer;
  assign drained = buffer_read;
  assign burst_pop = buffer_read && beat_last;

  // Strobe exactly rows 0..R-1 of the LSE array
  assign lse_rows_left = burst.rows - (ROWS_W'(burst.lse_first + LSE_BEAT_W'(beat)) << LseShift);

  always_comb begin
    beat_strobe = '1;
    if (burst.lse) begin
      for (int lane = 0; lane < LSE_PER_BEAT; lane++) begin
        beat_strobe[lane*4+:4] = {4{ROWS_W'(lane) < lse_rows_left}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      read_pointer <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= buffer_read && !burst.drop;
      if (buffer_read) begin
        read_pointer <= read_pointer + 1'b1;
        beat <= beat_last ? '0 : beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_read) begin
      pending_last   <= beat_last;
      pending_strobe <= beat_strobe;
    end
  end

  sk_fifo #(
      .WIDTH(DATA_W + STRB_W + 1),
      .DEPTH(BeatDepth)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_in_ready),
      .in_data  ({buffer_data, pending_strobe, pending_last}),
      .out_valid(out_valid),
      .out_ready(out_take),
      .out_data ({wr.w_data, wr.w_strb, wr.w_last}),
      .count    (out_count)
  );

  // Offer beats only for addresses offered on AW, and discard the beats of dropped addresses
  // Dropped bursts follow every offered burst of their job, so the head beat belongs to a dropped
  // burst exactly when no offered burst still owes beats and a dropped one does.
  logic [OfferedWidth-1:0] offered_open;
  logic                    w_open;

  assign w_open = offered_open != '0 || wr.aw_offer;
  assign wr.w_valid = out_valid && w_open;
  assign discard = out_valid && !w_open && dropped_open != '0;
  assign out_take = (wr.w_valid && wr.w_ready) || discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_open <= '0;
      dropped_open <= '0;
    end else begin
      offered_open <= offered_open + OfferedWidth'(wr.aw_offer) -
          OfferedWidth'(wr.w_valid && wr.w_ready && wr.w_last);
      dropped_open <= dropped_open + HeldWidth'(wr.aw_drop) - HeldWidth'(discard && wr.w_last);
    end
  end

  // Match write responses to bursts in order
  logic      response_valid;
  logic      retire;
  response_t response;
  logic      error_valid;
  logic      error_bit;
  logic      use_credit;
  logic      burst_error;
  logic      job_error;
  logic      event_valid;
  event_t    event_head;

  sk_fifo #(
      .WIDTH($bits(response_t)),
      .DEPTH(ResponseDepth)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (response_push),
      .in_ready (response_in_ready),
      .in_data  (response_in),
      .out_valid(response_valid),
      .out_ready(retire),
      .out_data (response),
      .count    (response_count)
  );

  sk_fifo #(
      .WIDTH(1),
      .DEPTH(ResponseDepth)
  ) u_errors (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr.b_valid),
      .in_ready (error_in_ready),
      .in_data  (wr.b_error),
      .out_valid(error_valid),
      .out_ready(retire && !response.empty && !use_credit),
      .out_data (error_bit),
      .count    (error_count)
  );

  sk_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(EventDepth)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_job),
      .in_ready (event_in_ready),
      .in_data  ({head.job, head.masked}),
      .out_valid(event_valid),
      .out_ready(retire && response.job_last),
      .out_data (event_head),
      .count    (event_count)
  );

  assign retire = response_valid && (response.empty || use_credit || error_valid) &&
      (!response.job_last || event_valid);
  assign burst_error = !response.empty && !use_credit && error_bit;

  // Count the jobs whose last response is still queued
  // While the head job issues, its own last response is not queued yet, so a retiring response
  // belongs to the head job exactly when no earlier job is left in the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_jobs <= '0;
    end else begin
      queued_jobs <= queued_jobs + QueuedJobsWidth'(response_push && response_in.job_last) -
          QueuedJobsWidth'(retire && response.job_last);
    end
  end

  assign head_error = retire && burst_error && queued_jobs == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_error <= 1'b0;
    end else if (retire) begin
      job_error <= !response.job_last && (job_error || burst_error);
    end
  end

  // Report the job once its last response is in
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.valid <= 1'b0;
    end else begin
      ev.valid <= retire && response.job_last;
    end
  end

  always_ff @(posedge clk) begin
    if (retire && response.job_last) begin
      ev.job <= event_head.job;
      ev.status <= (job_error || burst_error) ? ST_BUS : ST_SUCCESS;
      ev.data <= event_head.masked;
    end
  end

  assign ev.kind = EV_OUTPUT_DONE;

  // Track the addresses handed to the arbiter and not yet offered on AW
  logic [JOB_W-1:0] held_job;
  logic [JOB_W-1:0] held_job_next;
  logic             held_killed;
  logic [ JOBS-1:0] failed;

  assign held_job_next = hand_off ? head.job : held_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HeldWidth'(hand_off) - HeldWidth'(wr.aw_offer) - HeldWidth'(wr.aw_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_job <= '0;
    end else begin
      held_job <= held_job_next;
    end
  end

  // Mark jobs whose own write came back with an error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed <= '0;
    end else begin
      if (take_job) begin
        failed[head.job] <= 1'b0;
      end
      if (retire && burst_error) begin
        failed[event_head.job] <= 1'b1;
      end
    end
  end

  // Cancel the held addresses of a killed or failed job
  // The kill is registered against the job of the next cycle to keep the job_kill path out of the
  // arbiter's grant logic.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_killed <= 1'b0;
    end else begin
      held_killed <= job_kill[held_job_next] || failed[held_job_next];
    end
  end

  assign wr.aw_cancel = held != '0 && held_killed;

  // Count the dropped bursts whose responses never come
  // A credit stands in for the response of one burst of the job it was dropped from. The next
  // job waits for the credits to be used, so they never mix across jobs.
  logic [JOB_W-1:0] credit_job;

  assign use_credit = response_valid && !response.empty && credits != '0 &&
      event_head.job == credit_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= '0;
    end else begin
      credits <= credits + HeldWidth'(wr.aw_drop) - HeldWidth'(retire && use_credit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_job <= '0;
    end else if (wr.aw_drop) begin
      credit_job <= held_job;
    end
  end

endmodule
