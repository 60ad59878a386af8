// One ASAP7 fakeram macro

module sk_ram_sp_macro #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256,
    localparam int AddressWidth = $clog2(DEPTH)
) (
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] address,
    input  logic [       WIDTH-1:0] write_data,
    output logic [       WIDTH-1:0] read_data
);

  if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 256 && WIDTH == 34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 64 && WIDTH == 21) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 64 && WIDTH == 25) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 64 && WIDTH == 28) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else begin : g_unknown
    $error("no macro of this shape");
  end

endmodule
