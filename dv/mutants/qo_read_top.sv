// Output bank reads with flat ports for the mutant proof

module qo_read_top
  import sk_pkg::*;
#(
    parameter  int LANES        = 64,
    parameter  int MAX_HEAD_DIM = 64,
    localparam int WordWidth    = LANES / 64 * 2 * FP32_W,
    localparam int AddressWidth = $clog2(MAX_ROWS / (LANES / 64) * MAX_HEAD_DIM / 2)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    rd_enable,
    input  logic [       CTX_W-1:0] rd_ctx,
    input  logic [AddressWidth-1:0] rd_addr,
    output logic [   WordWidth-1:0] rd_data,
    input  logic                    wr_enable,
    input  logic [       CTX_W-1:0] wr_ctx,
    input  logic [AddressWidth-1:0] wr_addr,
    input  logic [   WordWidth-1:0] wr_data,
    input  logic                    final_rd_enable,
    input  logic [       CTX_W-1:0] final_rd_ctx,
    input  logic [AddressWidth-1:0] final_rd_addr,
    output logic [   WordWidth-1:0] final_rd_data
);

  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR    (LANES / 64)
  ) o ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR    (LANES / 64)
  ) o_final ();

  // Keep reads out of reset, as the arrays do, because a read issued in reset is answered
  assign o.rd_enable = rd_enable && rst_n;
  assign o.rd_ctx = rd_ctx;
  assign o.rd_addr = rd_addr;
  assign rd_data = o.rd_data;
  assign o.wr_enable = wr_enable;
  assign o.wr_ctx = wr_ctx;
  assign o.wr_addr = wr_addr;
  assign o.wr_data = wr_data;
  assign o_final.rd_enable = final_rd_enable;
  assign o_final.rd_ctx = final_rd_ctx;
  assign o_final.rd_addr = final_rd_addr;
  assign final_rd_data = o_final.rd_data;
  assign o_final.wr_enable = 1'b0;
  assign o_final.wr_ctx = '0;
  assign o_final.wr_addr = '0;
  assign o_final.wr_data = '0;

  sk_qo_store_o #(
      .LANES       (LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .o      (o),
      .o_final(o_final)
  );

endmodule
