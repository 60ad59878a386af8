// Copy write checker

module sk_append_copy_write_chk
  import sk_pkg::*;
#(
    parameter int BUFFER_DEPTH = 64,
    parameter int BURST_CAP = 32,
    parameter int BURST_DEPTH = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pass_start,
    input logic [                ADDR_W-1:0] pass_addr,
    input logic [               LINES_W-1:0] pass_limit,
    input logic                              pass_busy,
    input logic [               LINES_W-1:0] pass_lines,
    input logic                              pass_overflow,
    input logic                              push,
    input logic                              data_in_ready,
    input logic [$clog2(BUFFER_DEPTH+1)-1:0] data_count,
    input logic [$clog2(BUFFER_DEPTH+1)-1:0] unclaimed,
    input logic [ $clog2(BURST_DEPTH+1)-1:0] bursts_open,
    input logic                              aw_offer,
    input logic [                ADDR_W-1:0] offer_addr,
    input logic [               BEATS_W-1:0] offer_beats,
    input logic                              aw_valid,
    input logic                              aw_ready,
    input logic                              length_in_ready
);

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // Keep the plane region of the pass
  logic [ ADDR_W-1:0] region_start;
  logic [ ADDR_W-1:0] region_end;
  logic [LINES_W-1:0] region_lines;

  always_ff @(posedge clk) begin
    if (pass_start) begin
      region_start <= pass_addr;
      region_end   <= pass_addr + ADDR_W'({pass_limit, LINE_SHIFT'(0)});
      region_lines <= pass_limit;
    end
  end

  assert_start_idle :
  assert property (pass_start |-> !pass_busy && unclaimed == '0)
  else $error("copy write pass started over a busy one");

  // Check each burst as it is formed, because the next pass can start while it waits
  assert_inside_region :
  assert property (aw_offer |-> pass_busy && offer_addr >= region_start &&
                   offer_addr + ADDR_W'({offer_beats, LINE_SHIFT'(0)}) <= region_end)
  else $error("copy write burst outside the destination plane");

  assert_burst_cap :
  assert property (aw_offer |-> offer_beats != '0 && int'(offer_beats) <= BURST_CAP)
  else $error("copy write burst above the cap");

  // Never overrun the queues
  assert_data_room :
  assert property (push |-> data_in_ready)
  else $error("copy write buffer overrun");

  assert_length_room :
  assert property (aw_valid && aw_ready |-> length_in_ready)
  else $error("copy write length queue overrun");

  assert_open_bound :
  assert property (int'(bursts_open) <= BURST_DEPTH)
  else $error("too many copy write bursts open");

  // Buffer every unclaimed beat, and drop beats only past the limit
  assert_unclaimed_buffered :
  assert property (unclaimed <= data_count)
  else $error("unclaimed copy beats not in the buffer");

  assert_limit :
  assert property (pass_busy && !pass_overflow |-> pass_lines <= region_lines)
  else $error("copy write pass took more lines than its limit");

endmodule
