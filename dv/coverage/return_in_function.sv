// Early return counted as never taken

module return_in_function;
  function automatic logic [4:0] size_code(input logic [4:0] written);
    if (written == '0) begin
      return 5'd1;
    end else if (written > 5'd16) begin
      return 5'd16;
    end
    return written;
  endfunction

  logic [4:0] inputs[3];
  logic [4:0] result;
  int base;

  // Take every return once, from a plusarg so that nothing folds to a constant
  initial begin
    if (!$value$plusargs("base=%d", base)) base = 0;
    inputs[0] = 5'(base);
    inputs[1] = 5'(base + 20);
    inputs[2] = 5'(base + 3);
    for (int index = 0; index < 3; index++) begin
      result = size_code(inputs[index]);
      $display("size_code(%0d) = %0d", inputs[index], result);
    end
    $finish;
  end
endmodule
