// Rice running sums

module sk_rice_sums #(
    parameter  int MAPPED_WIDTH = 10,
    localparam int SumWidth     = 16,
    localparam int CountWidth   = 7
) (
    input  logic [    SumWidth-1:0] sum,
    input  logic [  CountWidth-1:0] count,
    input  logic [MAPPED_WIDTH-1:0] mapped,
    output logic [             2:0] parameter_k,
    output logic [    SumWidth-1:0] sum_next,
    output logic [  CountWidth-1:0] count_next
);

  localparam int MaxParameter = 7;
  localparam logic [CountWidth-1:0] CountLimit = 7'd64;

  // Pick the smallest k with count * 2^k >= sum
  always_comb begin
    parameter_k = '0;
    for (int k = 0; k < MaxParameter; k++) begin
      if ((SumWidth'(count) << k) < sum) begin
        parameter_k = parameter_k + 3'd1;
      end
    end
  end

  // Add the mapped delta, halving both sums at the count limit
  logic [SumWidth-1:0] sum_added;
  logic                full;

  assign sum_added  = sum + SumWidth'(mapped);
  assign full       = count == CountLimit;
  assign sum_next   = full ? sum_added >> 1 : sum_added;
  assign count_next = (full ? CountLimit >> 1 : count) + 7'd1;

endmodule
