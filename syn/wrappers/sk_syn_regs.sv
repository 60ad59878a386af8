// Register bank synthesis wrapper

module sk_syn_regs
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    parameter int MAX_BURSTS = 8,
    parameter int BTC_ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // Configuration
    output logic cfg_enable,
    output logic [ADDR_W-1:0] cfg_kv_base,
    output logic [5:0] cfg_frame_shift,
    output sk_ring_cfg_t cfg_ring[QUEUES],
    output logic [QUEUES-1:0] cfg_drain_request,
    output logic [QUEUES-1:0] cfg_abort_request,
    output sk_cring_cfg_t cfg_cring,
    output sk_slot_t cfg_slot[SLOTS],
    output logic [GEN_W-1:0] cfg_slot_gen[SLOTS],

    // Status and counters
    input logic [RING_INDEX_W-1:0] stat_ring_head[QUEUES],
    input logic [QUEUES-1:0] stat_ring_drained,
    input logic [QUEUES-1:0] stat_ring_draining,
    input logic [QUEUES-1:0] stat_ring_aborting,
    input logic [RING_INDEX_W-1:0] stat_cring_tail,
    input logic stat_record_written,
    input logic stat_job_failed,
    input logic [TAG_W-1:0] stat_fail_tag,
    input logic [RING_INDEX_W-1:0] stat_fail_index,
    input sk_status_e stat_fail_status,
    input logic [QUEUE_W-1:0] stat_fail_queue,
    input sk_status_e stat_lost_status,
    input logic stat_record_lost,
    input logic [RING_INDEX_W-1:0] stat_lost_slot,
    input logic stat_idle,
    input logic [1:0] stat_read_beat,
    input logic stat_write_beat,
    input logic stat_btc_hit,
    input logic stat_btc_miss,
    input logic stat_fence_done,
    input logic [31:0] stat_fence_cycles,

    output logic irq
);

  // Unit interfaces
  sk_cfg_if cfg_if ();
  sk_stat_if stat_if ();

  // Connect configuration
  assign cfg_enable = cfg_if.enable;
  assign cfg_kv_base = cfg_if.kv_base;
  assign cfg_frame_shift = cfg_if.frame_shift;
  assign cfg_ring = cfg_if.ring;
  assign cfg_drain_request = cfg_if.drain_request;
  assign cfg_abort_request = cfg_if.abort_request;
  assign cfg_cring = cfg_if.cring;
  assign cfg_slot = cfg_if.slot;
  assign cfg_slot_gen = cfg_if.slot_gen;

  // Connect status and counters
  assign stat_if.ring_head = stat_ring_head;
  assign stat_if.ring_drained = stat_ring_drained;
  assign stat_if.ring_draining = stat_ring_draining;
  assign stat_if.ring_aborting = stat_ring_aborting;
  assign stat_if.cring_tail = stat_cring_tail;
  assign stat_if.record_written = stat_record_written;
  assign stat_if.job_failed = stat_job_failed;
  assign stat_if.fail_tag = stat_fail_tag;
  assign stat_if.fail_index = stat_fail_index;
  assign stat_if.fail_status = stat_fail_status;
  assign stat_if.fail_queue = stat_fail_queue;
  assign stat_if.lost_status = stat_lost_status;
  assign stat_if.record_lost = stat_record_lost;
  assign stat_if.lost_slot = stat_lost_slot;
  assign stat_if.idle = stat_idle;
  assign stat_if.read_beat = stat_read_beat;
  assign stat_if.write_beat = stat_write_beat;
  assign stat_if.btc_hit = stat_btc_hit;
  assign stat_if.btc_miss = stat_btc_miss;
  assign stat_if.fence_done = stat_fence_done;
  assign stat_if.fence_cycles = stat_fence_cycles;

  // Instantiate the unit
  sk_regs #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .MAX_BURSTS(MAX_BURSTS),
      .BTC_ENTRIES(BTC_ENTRIES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .cfg(cfg_if.regs),
      .stat(stat_if.regs),
      .irq(irq)
  );

endmodule
