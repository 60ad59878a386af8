// RAM-backed FIFO internal checker

module sk_fifo_ram_chk #(
    parameter int DEPTH = 256,
    parameter int STAGE_DEPTH = 3,
    localparam int CountWidth = $clog2(DEPTH + 1),
    localparam int PointerWidth = $clog2(DEPTH)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  CountWidth-1:0] count,
    input logic [  CountWidth-1:0] ram_count,
    input logic                    read_pending,
    input logic [ STAGE_DEPTH-1:0] stage_valid,
    input logic                    ram_write,
    input logic                    ram_read,
    input logic [PointerWidth-1:0] write_pointer,
    input logic [PointerWidth-1:0] read_pointer
);

  int   entries;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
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

  assign entries = int'(ram_count) + int'(read_pending) + $countones(stage_valid);

  // Account for every entry
  assert_entries_accounted :
  assert property (int'(count) == entries)
  else $error("entries lost or duplicated between RAM and output stage");

  // Fill output slots from slot 0
  assert_stage_packed :
  assert property ((stage_valid & (stage_valid + 1'b1)) == '0)
  else $error("output stage has a hole");

  // Read only stored rows
  assert_read_only_when_stored :
  assert property (ram_read |-> ram_count != '0)
  else $error("RAM read with no stored entry");

  assert_no_read_during_write :
  assert property (ram_write && ram_read |-> write_pointer != read_pointer)
  else $error("RAM read of the row being written");

endmodule
