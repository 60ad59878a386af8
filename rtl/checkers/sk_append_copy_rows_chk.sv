// Append row writer checker

module sk_append_copy_rows_chk
  import sk_pkg::*;
#(
    parameter int COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   aw_offer,
    input logic [    EPOCH_W-1:0] offer_epoch,
    input logic [    EPOCH_W-1:0] epoch,
    input logic [            1:0] split,
    input logic [            1:0] aside,
    input logic                   b_valid,
    input logic [COUNT_WIDTH-1:0] b_writes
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

  // Offer no write with a translation of an epoch the engine has seen end
  assert_append_epoch :
  assert property (aw_offer |-> offer_epoch == epoch)
  else $error("append write offered with an old-epoch translation");

  // Keep at most one translation aside per page
  assert_single_aside :
  assert property ((split & aside) == '0)
  else $error("second translation set aside for a page");

  // Answer only writes of a counted translation
  assert_write_counted :
  assert property (b_valid |-> b_writes != '0)
  else $error("append write response for a translation with no write open");

endmodule
