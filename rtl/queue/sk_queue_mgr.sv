// Queue manager

module sk_queue_mgr
  import sk_pkg::*;
  import sk_queue_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input logic                 clk,
    input logic                 rst_n,
          sk_cfg_if.core        cfg,
          sk_stat_if.queue      stat,
          sk_rd_if.client       desc_rd,
          sk_dispatch_if.source dispatch,
          sk_cmd_if.source      cmd,
          sk_inval_if.source    inval,
          sk_event_if.sink      ev_fetch,
          sk_event_if.sink      ev_decoder0,
          sk_event_if.sink      ev_decoder1,
          sk_event_if.sink      ev_append,
          sk_event_if.sink      ev_finalize,
          sk_event_if.sink      ev_store,
          sk_wr_if.client       record_wr
);

  // Configuration
  sk_slot_t         [        SLOTS-1:0]             slot;
  logic             [        SLOTS-1:0][ GEN_W-1:0] slot_gen;
  logic             [       QUEUES-1:0][       7:0] weight;

  // Rings and descriptor reads
  logic             [       QUEUES-1:0]             fetch_request;
  logic             [       QUEUES-1:0][ADDR_W-1:0] fetch_addr;
  logic             [       QUEUES-1:0]             fetch_issue;
  logic             [       QUEUES-1:0]             load_valid;
  logic             [       DATA_W-1:0]             load_data;
  logic                                             load_error;
  logic                                             fetch_busy;
  logic             [       QUEUES-1:0]             offer;
  logic             [       QUEUES-1:0]             checking;
  sk_queue_head_t   [       QUEUES-1:0]             head;
  logic             [       QUEUES-1:0]             grant;

  // Job table
  logic                                             alloc_valid;
  logic             [        JOB_W-1:0]             alloc_entry;
  sk_queue_alloc_t                                  alloc;
  logic                                             free_valid;
  logic             [        JOB_W-1:0]             free_entry;
  logic             [         JOBS-1:0]             in_use;
  logic             [         JOBS-1:0]             complete;
  logic             [         JOBS-1:0][ KEY_W-1:0] entry_key;
  logic             [         JOBS-1:0]             append_pending;
  logic             [       QUEUES-1:0]             queue_busy;
  logic             [       QUEUES-1:0]             queue_aborting;
  sk_queue_result_t [         JOBS-1:0]             result;
  logic             [     CONTEXTS-1:0]             kill;
  logic             [         JOBS-1:0]             job_kill;

  // Events
  logic             [EVENT_SOURCES-1:0]             event_valid;
  logic             [EVENT_SOURCES-1:0][ JOB_W-1:0] event_job;
  sk_event_e        [EVENT_SOURCES-1:0]             event_kind;
  sk_status_e       [EVENT_SOURCES-1:0]             event_status;
  logic             [EVENT_SOURCES-1:0][      63:0] event_data;

  // Ring aborts, taken at the edge that ends their APB transfer
  logic             [       QUEUES-1:0]             abort_request;

  // Completion records
  logic                                             record_start;
  logic             [        JOB_W-1:0]             record_start_entry;
  logic                                             record_done;
  logic             [        JOB_W-1:0]             record_done_entry;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot[s] = cfg.slot[s];
      slot_gen[s] = cfg.slot_gen[s];
    end
    for (int q = 0; q < QUEUES; q++) begin
      weight[q] = cfg.ring[q].weight;
    end
  end

  // Delay each abort request by one edge, because the register bank decodes it one edge before
  // the transfer ends and a grant at that edge must still dispatch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_request <= '0;
    end else begin
      abort_request <= cfg.abort_request;
    end
  end

  // Rings
  for (genvar q = 0; q < QUEUES; q++) begin : g_ring
    sk_queue_ring #(
        .MAX_HEAD_DIM(MAX_HEAD_DIM)
    ) u_ring (
        .clk                 (clk),
        .rst_n               (rst_n),
        .enable              (cfg.enable),
        .ring_base           (cfg.ring[q].base),
        .ring_size_log2      (cfg.ring[q].size_log2),
        .ring_tail           (cfg.ring[q].tail),
        .ring_pause          (cfg.ring[q].pause),
        .drain_request       (cfg.drain_request[q]),
        .abort_request       (abort_request[q]),
        .slot                (slot),
        .slot_gen            (slot_gen),
        .frame_shift         (cfg.frame_shift),
        .fetch_request       (fetch_request[q]),
        .fetch_addr          (fetch_addr[q]),
        .fetch_issue         (fetch_issue[q]),
        .load_valid          (load_valid[q]),
        .load_data           (load_data),
        .load_error          (load_error),
        .entry_key           (entry_key),
        .entry_append_pending(append_pending),
        .queue_busy          (queue_busy[q]),
        .queue_aborting      (queue_aborting[q]),
        .offer               (offer[q]),
        .checking            (checking[q]),
        .head                (head[q]),
        .grant               (grant[q]),
        .ring_head           (stat.ring_head[q]),
        .drained             (stat.ring_drained[q]),
        .draining            (stat.ring_draining[q]),
        .aborting            (stat.ring_aborting[q])
    );
  end

  // Descriptor reads
  sk_queue_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (fetch_request),
      .request_addr(fetch_addr),
      .issue       (fetch_issue),
      .load_valid  (load_valid),
      .load_data   (load_data),
      .load_error  (load_error),
      .busy        (fetch_busy),
      .desc_rd     (desc_rd)
  );

  // Arbitration and dispatch
  sk_queue_dispatch u_dispatch (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer      (offer),
      .checking   (checking),
      .head       (head),
      .weight     (weight),
      .grant      (grant),
      .free_valid (free_valid),
      .free_entry (free_entry),
      .alloc_valid(alloc_valid),
      .alloc_entry(alloc_entry),
      .alloc      (alloc),
      .kill       (kill),
      .job_kill   (job_kill),
      .dispatch   (dispatch),
      .cmd        (cmd),
      .inval      (inval)
  );

  // Event sources, earlier ones win a same-cycle error
  always_comb begin
    event_valid = {
      ev_store.valid,
      ev_finalize.valid,
      ev_append.valid,
      ev_decoder1.valid,
      ev_decoder0.valid,
      ev_fetch.valid
    };
    event_job = {
      ev_store.job, ev_finalize.job, ev_append.job, ev_decoder1.job, ev_decoder0.job, ev_fetch.job
    };
    event_kind = {
      ev_store.kind,
      ev_finalize.kind,
      ev_append.kind,
      ev_decoder1.kind,
      ev_decoder0.kind,
      ev_fetch.kind
    };
    event_status = {
      ev_store.status,
      ev_finalize.status,
      ev_append.status,
      ev_decoder1.status,
      ev_decoder0.status,
      ev_fetch.status
    };
    event_data = {
      ev_store.data,
      ev_finalize.data,
      ev_append.data,
      ev_decoder1.data,
      ev_decoder0.data,
      ev_fetch.data
    };
  end

  // Job table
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
      .inval_done_valid  (inval.done_valid),
      .inval_done_job    (inval.done_job),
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

  // Completion records
  sk_queue_record u_record (
      .clk               (clk),
      .rst_n             (rst_n),
      .cring             (cfg.cring),
      .complete          (complete),
      .result            (result),
      .record_start      (record_start),
      .record_start_entry(record_start_entry),
      .record_done       (record_done),
      .record_done_entry (record_done_entry),
      .cring_tail        (stat.cring_tail),
      .record_written    (stat.record_written),
      .job_failed        (stat.job_failed),
      .fail_tag          (stat.fail_tag),
      .fail_index        (stat.fail_index),
      .fail_status       (stat.fail_status),
      .fail_queue        (stat.fail_queue),
      .lost_status       (stat.lost_status),
      .record_lost       (stat.record_lost),
      .lost_slot         (stat.lost_slot),
      .record_wr         (record_wr)
  );

  // Idle once nothing is read, held in the table or in flight on a port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.idle <= 1'b1;
    end else begin
      stat.idle <= !fetch_busy && !(|in_use) && stat.read_idle && stat.write_idle;
    end
  end

endmodule
