// One ASAP7 fakeregfile macro

module sk_ram_1r1w_macro #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int AddressWidth = $clog2(DEPTH)
) (
    input  logic                    clk,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] write_address,
    input  logic [       WIDTH-1:0] write_data,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       WIDTH-1:0] read_data
);

  // Tie the write mask high, since every write covers the whole word
  // A mask that follows the write enable would avoid the tie cells, but it loads the enable
  // with 64 more pins, and synthesis does not buffer a net that leaves its kept module.
  if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in ('1)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in ('1)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in ('1)
    );
  end else begin : g_unknown
    $error("no macro of this shape");
  end

endmodule
