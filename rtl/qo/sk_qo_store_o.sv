// Output accumulator banks

module sk_qo_store_o
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256
) (
    input logic           clk,
    input logic           rst_n,
          sk_orw_if.store o,
          sk_orw_if.store o_final
);

  localparam int RowsPar = LANES / 64;
  localparam int WordWidth = RowsPar * 2 * FP32_W;
  localparam int AddressWidth = $clog2(MAX_ROWS / RowsPar * MAX_HEAD_DIM / 2);
  localparam int Banks = 2;
  localparam int BankDepth = (1 << AddressWidth) / Banks;

  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    logic             bank;
  } read_sel_t;

  logic      [WordWidth-1:0] bank_read_data[CONTEXTS][Banks];
  read_sel_t                 user_read;
  read_sel_t                 final_read;

  // Bank by context and address bit 0
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic                    write_here;
      logic                    read_here;
      logic                    final_here;
      logic [AddressWidth-2:0] address;

      assign write_here = o.wr_enable && o.wr_ctx == CTX_W'(c) && o.wr_addr[0] == 1'(b);
      assign read_here = o.rd_enable && o.rd_ctx == CTX_W'(c) && o.rd_addr[0] == 1'(b);
      assign final_here = o_final.rd_enable && o_final.rd_ctx == CTX_W'(c) &&
          o_final.rd_addr[0] == 1'(b);

      always_comb begin
        if (write_here) begin
          address = o.wr_addr[AddressWidth-1:1];
        end else if (read_here) begin
          address = o.rd_addr[AddressWidth-1:1];
        end else begin
          address = o_final.rd_addr[AddressWidth-1:1];
        end
      end

      sk_ram_sp #(
          .DEPTH(BankDepth),
          .WIDTH(WordWidth)
      ) u_ram (
          .clk         (clk),
          .enable      (write_here || read_here || final_here),
          .write_enable(write_here),
          .address     (address),
          .write_data  (o.wr_data),
          .read_data   (bank_read_data[c][b])
      );
    end
  end

  // Remember which bank answers each read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      user_read.valid  <= 1'b0;
      final_read.valid <= 1'b0;
    end else begin
      user_read.valid  <= o.rd_enable;
      final_read.valid <= o_final.rd_enable;
    end
  end

  always_ff @(posedge clk) begin
    user_read.ctx   <= o.rd_ctx;
    user_read.bank  <= o.rd_addr[0];
    final_read.ctx  <= o_final.rd_ctx;
    final_read.bank <= o_final.rd_addr[0];
  end

  // Register the word, two cycles after the request
  always_ff @(posedge clk) begin
    if (user_read.valid) begin
      o.rd_data <= bank_read_data[user_read.ctx][user_read.bank];
    end
    if (final_read.valid) begin
      o_final.rd_data <= bank_read_data[final_read.ctx][final_read.bank];
    end
  end

endmodule
