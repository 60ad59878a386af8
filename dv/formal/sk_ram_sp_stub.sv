// Single-port RAM cut for proofs

// The read data is left undriven, so the proof takes it as a free input every cycle.
module sk_ram_sp #(
    parameter  int DEPTH        = 256,
    parameter  int WIDTH        = 32,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] address,
    input  logic [       WIDTH-1:0] write_data,
    output logic [       WIDTH-1:0] read_data
);
endmodule
