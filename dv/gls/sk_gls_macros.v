// Macro models for gate-level simulation

// Single-port fakeram
// The platform model ORs the write data into the word and drives X while
// ce_in is low. This model writes the word and holds rd_out between reads, as a
// compiled SRAM does. A read in a write cycle returns the old word, as in the
// platform model. An unknown enable, or an unknown address in a write,
// corrupts the whole array.
module sk_gls_ram_sp #(
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter ADDR_W = 4
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // Fill the array with random words on request, as a powered-up SRAM holds
  integer bit_index;
  initial begin
    if ($test$plusargs("sk_ram_random")) begin
      for (word = 0; word < DEPTH; word = word + 1)
        for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1)
          mem[word][bit_index] = $random;
    end
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && ^{we_in, addr_in} !== 1'bx) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
      if (we_in !== 1'b0)
        for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
    end
  end
endmodule

// One-read one-write fakeregfile
// A read of the word written in the same cycle returns the old word. Write
// mask bits at 1 select the bits written.
module sk_gls_regfile #(
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter ADDR_W = 4
) (
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // Fill the array with random words on request, as a powered-up SRAM holds
  integer bit_index;
  initial begin
    if ($test$plusargs("sk_ram_random")) begin
      for (word = 0; word < DEPTH; word = word + 1)
        for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1)
          mem[word][bit_index] = $random;
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx)
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    else if (wen_in !== 1'b0)
      for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= {WIDTH{1'bx}};
  end
endmodule

module fakeram7_256x256 (
    output [255:0] rd_out,
    input [7:0] addr_in,
    input we_in,
    input [255:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (256),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x256 (
    output [255:0] rd_out,
    input [5:0] addr_in,
    input we_in,
    input [255:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (256),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_2048x39 (
    output [38:0] rd_out,
    input [10:0] addr_in,
    input we_in,
    input [38:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (39),
      .DEPTH (2048),
      .ADDR_W(11)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_256x32 (
    output [31:0] rd_out,
    input [7:0] addr_in,
    input we_in,
    input [31:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (32),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_256x34 (
    output [33:0] rd_out,
    input [7:0] addr_in,
    input we_in,
    input [33:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (34),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_128x64 (
    output [63:0] rd_out,
    input [6:0] addr_in,
    input we_in,
    input [63:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (64),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x21 (
    output [20:0] rd_out,
    input [5:0] addr_in,
    input we_in,
    input [20:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (21),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x25 (
    output [24:0] rd_out,
    input [5:0] addr_in,
    input we_in,
    input [24:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (25),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x28 (
    output [27:0] rd_out,
    input [5:0] addr_in,
    input we_in,
    input [27:0] wd_in,
    input clk,
    input ce_in
);
  sk_gls_ram_sp #(
      .WIDTH (28),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeregfile_128x64 (
    output [63:0] rdata_out,
    input [6:0] raddr_in,
    input ren_in,
    input [63:0] wdata_in,
    input [6:0] waddr_in,
    input wen_in,
    input [63:0] wmask_in,
    input rclk,
    input wclk
);
  sk_gls_regfile #(
      .WIDTH (64),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_ram (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_64x64 (
    output [63:0] rdata_out,
    input [5:0] raddr_in,
    input ren_in,
    input [63:0] wdata_in,
    input [5:0] waddr_in,
    input wen_in,
    input [63:0] wmask_in,
    input rclk,
    input wclk
);
  sk_gls_regfile #(
      .WIDTH (64),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_ram (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_32x46 (
    output [45:0] rdata_out,
    input [4:0] raddr_in,
    input ren_in,
    input [45:0] wdata_in,
    input [4:0] waddr_in,
    input wen_in,
    input [45:0] wmask_in,
    input rclk,
    input wclk
);
  sk_gls_regfile #(
      .WIDTH (46),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_ram (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule
