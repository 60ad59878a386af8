// Copy read checker

module sk_append_copy_read_chk
  import sk_pkg::*;
#(
    parameter int BUFFER_DEPTH = 128
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              req_valid,
    input logic [               BEATS_W-1:0] req_beats,
    input logic                              rsp_valid,
    input logic                              rsp_ready,
    input logic                              data_in_ready,
    input logic [$clog2(BUFFER_DEPTH+1)-1:0] reserved,
    input logic [$clog2(BUFFER_DEPTH+1)-1:0] read_out,
    input logic [$clog2(BUFFER_DEPTH+1)-1:0] data_count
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

  // Reserve exactly the offered, outstanding and buffered beats
  assert_reservation :
  assert property (32'(reserved) == 32'(data_count) + 32'(read_out) +
                   (req_valid ? 32'(req_beats) : 0) && int'(reserved) <= BUFFER_DEPTH)
  else $error("copy read reservation does not match the beats it covers");

  // Take every returning beat at once
  assert_buffer_room :
  assert property (rsp_valid |-> rsp_ready && data_in_ready && read_out != '0)
  else $error("copy read beat without room or request");

endmodule
