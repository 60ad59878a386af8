// Register bank configuration

interface sk_cfg_if;
  import sk_pkg::*;

  logic                       enable;
  logic          [ADDR_W-1:0] kv_base;
  logic          [       5:0] frame_shift;
  sk_ring_cfg_t               ring          [QUEUES];
  logic          [QUEUES-1:0] drain_request;
  logic          [QUEUES-1:0] abort_request;
  sk_cring_cfg_t              cring;
  sk_slot_t                   slot          [ SLOTS];
  logic          [ GEN_W-1:0] slot_gen      [ SLOTS];

  modport regs(
      output enable,
      output kv_base,
      output frame_shift,
      output ring,
      output drain_request,
      output abort_request,
      output cring,
      output slot,
      output slot_gen
  );

  modport core(
      input enable,
      input kv_base,
      input frame_shift,
      input ring,
      input drain_request,
      input abort_request,
      input cring,
      input slot,
      input slot_gen
  );

endinterface
