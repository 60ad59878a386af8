// Ring read-ahead and head checker

module sk_queue_ring_chk
  import sk_pkg::*;
  import sk_queue_pkg::*;
#(
    localparam int AheadWidth = $clog2(DESC_AHEAD + 1)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         enable,
    input logic                                         fetch_request,
    input logic                                         fetch_issue,
    input logic                                         load_valid,
    input logic                                         ahead_ready,
    input logic           [  AheadWidth-1:0]            ahead_count,
    input logic           [  AheadWidth-1:0]            ahead,
    input logic                                         head_valid,
    input logic                                         offer,
    input logic                                         grant,
    input logic                                         announced,
    input logic                                         abort_walk,
    input logic           [RING_INDEX_W-1:0]            abort_tail,
    input logic           [RING_INDEX_W-1:0]            tail,
    input logic           [RING_INDEX_W-1:0]            read_index,
    input logic           [RING_INDEX_W-1:0]            head_index,
    input logic           [RING_INDEX_W-1:0]            ring_head,
    input logic           [RING_INDEX_W-1:0]            read_pointer,
    input logic           [RING_INDEX_W-1:0]            index_mask,
    input sk_slot_t       [       SLOTS-1:0]            slot,
    input logic           [       SLOTS-1:0][GEN_W-1:0] slot_gen,
    // Only the slot, generation and status fields of the head are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input sk_queue_head_t                               head
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Reads in flight, kept here from the issues and returns
  logic     [  AheadWidth-1:0]            in_flight;
  logic     [RING_INDEX_W-1:0]            read_distance;
  logic     [RING_INDEX_W-1:0]            announced_distance;
  logic     [RING_INDEX_W-1:0]            abort_distance;
  logic     [RING_INDEX_W-1:0]            head_next;
  sk_slot_t [       SLOTS-1:0]            slot_before;
  logic     [       SLOTS-1:0][GEN_W-1:0] generation_before;
  logic     [      SLOT_W-1:0]            named_slot;
  logic                                   stale;
  logic                                   generation_checked;
  logic                                   generation_differs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + AheadWidth'(fetch_issue) - AheadWidth'(load_valid);
    end
  end

  // Distances from HEAD across the wrap
  assign read_distance = (read_index - head_index) & index_mask;
  assign announced_distance = (tail - head_index) & index_mask;
  assign abort_distance = (abort_tail - head_index) & index_mask;
  assign head_next = (head_index + 1'b1) & index_mask;

  // Reads: only announced descriptors, in ring order, each once, within the read-ahead
  assert_issue_requested :
  assert property (fetch_issue |-> fetch_request)
  else $error("descriptor read issued for a ring that did not ask");

  assert_request_announced :
  assert property (fetch_request |-> read_distance < announced_distance
                   && ahead < AheadWidth'(DESC_AHEAD))
  else $error("descriptor read requested past TAIL or beyond the read-ahead");

  assert_request_enabled :
  assert property (fetch_request |-> enable || (abort_walk && read_distance < abort_distance))
  else $error("descriptor read requested with CTRL.ENABLE clear outside an abort");

  assert_read_pointer_at_distance :
  assert property (read_distance == RING_INDEX_W'(ahead))
  else $error("read pointer %0d is not %0d ahead of HEAD %0d", read_index, ahead, head_index);

  assert_read_pointer_moves_at_issue :
  assert property (read_pointer != $past(read_pointer) |-> $past(fetch_issue))
  else $error("read pointer moved without a read");

  assert_load_expected :
  assert property (load_valid |-> in_flight != '0 && ahead_ready)
  else $error("descriptor returned to a ring without a read or without FIFO space");

  assert_ahead_accounted :
  assert property (ahead == in_flight + ahead_count)
  else
    $error("read-ahead count %0d is not %0d in flight and %0d held", ahead, in_flight, ahead_count);

  // Head
  assert_grant_offered :
  assert property (grant |-> offer && head_valid && announced)
  else $error("grant to a ring without an offered head");

  assert_head_moves_at_grant :
  assert property (ring_head != $past(ring_head) |-> $past(grant))
  else $error("ring head moved without a dispatch");

  assert_head_moves_by_one :
  assert property (grant |=> ring_head == $past(head_next))
  else $error("ring head did not move by one");

  // Slot fields and generation of a grant, both from the cycle before it
  always_ff @(posedge clk) begin
    slot_before <= slot;
    generation_before <= slot_gen;
  end

  assign named_slot = head.desc.slot;
  assign stale = head.status == ST_STALE_SLOT;
  assign generation_checked = stale || head.kind == KIND_ATTENTION
                           || (head.kind == KIND_COMMAND && head.desc.opcode == OP_COMPRESS);
  assign generation_differs = head.desc.generation != generation_before[named_slot];

  assert_grant_slot_of_cycle_before :
  assert property (grant |-> head.slot == slot_before[named_slot])
  else $error("grant with slot %0d fields other than those of the cycle before", named_slot);

  assert_grant_generation_of_cycle_before :
  assert property (grant && generation_checked |-> stale == generation_differs)
  else
    $error(
        "grant of slot %0d with status %0d against the generation of the cycle before",
        named_slot,
        head.status
    );

endmodule
