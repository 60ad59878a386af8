// Status and counter events towards the register bank

interface sk_stat_if;
  import sk_pkg::*;

  logic       [RING_INDEX_W-1:0] ring_head      [QUEUES];
  logic       [      QUEUES-1:0] ring_drained;
  logic       [      QUEUES-1:0] ring_draining;
  logic       [      QUEUES-1:0] ring_aborting;
  logic       [RING_INDEX_W-1:0] cring_tail;
  logic                          record_written;
  logic                          job_failed;
  logic       [       TAG_W-1:0] fail_tag;
  logic       [RING_INDEX_W-1:0] fail_index;
  sk_status_e                    fail_status;
  logic       [     QUEUE_W-1:0] fail_queue;
  sk_status_e                    lost_status;
  logic                          record_lost;
  logic       [RING_INDEX_W-1:0] lost_slot;
  logic                          idle;
  logic                          read_idle;
  logic                          write_idle;
  logic       [             1:0] read_beat;
  logic                          write_beat;
  logic                          btc_hit;
  logic                          btc_miss;
  logic                          fence_done;
  logic       [            31:0] fence_cycles;

  modport regs(
      input ring_head,
      input ring_drained,
      input ring_draining,
      input ring_aborting,
      input cring_tail,
      input record_written,
      input job_failed,
      input fail_tag,
      input fail_index,
      input fail_status,
      input fail_queue,
      input lost_status,
      input record_lost,
      input lost_slot,
      input idle,
      input read_beat,
      input write_beat,
      input btc_hit,
      input btc_miss,
      input fence_done,
      input fence_cycles
  );

  modport queue(
      output ring_head,
      output ring_drained,
      output ring_draining,
      output ring_aborting,
      output cring_tail,
      output record_written,
      output job_failed,
      output fail_tag,
      output fail_index,
      output fail_status,
      output fail_queue,
      output lost_status,
      output record_lost,
      output lost_slot,
      output idle,
      input read_idle,
      input write_idle
  );

  modport fetch(output read_beat, output read_idle);

  modport finalize(output write_beat, output write_idle);

  modport walker(output btc_hit, output btc_miss, output fence_done, output fence_cycles);

endinterface
