// Job table proof harness

module sk_queue_table_formal
  import sk_pkg::*;
  import sk_queue_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           alloc_valid,
    input logic            [        JOB_W-1:0]            alloc_entry,
    input sk_queue_alloc_t                                alloc,
    input logic            [EVENT_SOURCES-1:0]            event_valid,
    input logic            [EVENT_SOURCES-1:0][JOB_W-1:0] event_job,
    input sk_event_e       [EVENT_SOURCES-1:0]            event_kind,
    input sk_status_e      [EVENT_SOURCES-1:0]            event_status,
    input logic            [EVENT_SOURCES-1:0][     63:0] event_data,
    input logic                                           inval_done_valid,
    input logic            [        JOB_W-1:0]            inval_done_job,
    input logic            [       QUEUES-1:0]            abort_request,
    input logic                                           record_start,
    input logic            [        JOB_W-1:0]            record_start_entry,
    input logic                                           record_done,
    input logic            [        JOB_W-1:0]            record_done_entry
);

  logic                                       free_valid;
  logic             [   JOB_W-1:0]            free_entry;
  logic             [    JOBS-1:0]            in_use;
  logic             [    JOBS-1:0]            complete;
  logic             [    JOBS-1:0][KEY_W-1:0] entry_key;
  logic             [    JOBS-1:0]            append_pending;
  logic             [  QUEUES-1:0]            queue_busy;
  logic             [  QUEUES-1:0]            queue_aborting;
  sk_queue_result_t [    JOBS-1:0]            result;
  logic             [CONTEXTS-1:0]            kill;
  logic             [    JOBS-1:0]            job_kill;

  // Start in reset
  /* verilator lint_off PROCASSINIT */
  logic                                       first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  sk_queue_table u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_entry       (alloc_entry),
      .alloc             (alloc),
      .event_valid       (event_valid),
      .event_job         (event_job),
      .event_kind        (event_kind),
      .event_status      (event_status),
      .event_data        (event_data),
      .inval_done_valid  (inval_done_valid),
      .inval_done_job    (inval_done_job),
      .abort_request     (abort_request),
      .record_start      (record_start),
      .record_start_entry(record_start_entry),
      .record_done       (record_done),
      .record_done_entry (record_done_entry),
      .free_valid        (free_valid),
      .free_entry        (free_entry),
      .in_use            (in_use),
      .complete          (complete),
      .entry_key         (entry_key),
      .append_pending    (append_pending),
      .queue_busy        (queue_busy),
      .queue_aborting    (queue_aborting),
      .result            (result),
      .kill              (kill),
      .job_kill          (job_kill)
  );

endmodule

bind sk_queue_table sk_queue_table_prop_chk #(
    .FAIR(1'b1)
) u_prop_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .alloc_valid       (alloc_valid),
    .alloc_entry       (alloc_entry),
    .alloc_kind        (alloc.kind),
    .alloc_append      (alloc.append),
    .event_valid       (event_valid),
    .event_job         (event_job),
    .event_kind        (event_kind),
    .inval_done_valid  (inval_done_valid),
    .inval_done_job    (inval_done_job),
    .record_start      (record_start),
    .record_start_entry(record_start_entry),
    .record_done       (record_done),
    .record_done_entry (record_done_entry),
    .free_valid        (free_valid),
    .free_entry        (free_entry),
    .in_use            (in_use),
    .complete          (complete)
);
