// Common cell checker binds

bind sk_fifo sk_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind sk_fifo_ram sk_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind sk_fifo_ram sk_fifo_ram_chk #(
    .DEPTH      (DEPTH),
    .STAGE_DEPTH(StageDepth)
) u_fifo_ram_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .count        (count),
    .ram_count    (ram_count),
    .read_pending (read_pending),
    .stage_valid  (stage_valid),
    .ram_write    (ram_write),
    .ram_read     (ram_read),
    .write_pointer(write_pointer),
    .read_pointer (read_pointer)
);

bind sk_reg_slice sk_reg_slice_chk u_reg_slice_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready)
);

bind sk_reg_slice sk_handshake_chk #(
    .WIDTH(WIDTH)
) u_out_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);

bind sk_rr_arb sk_arb_chk #(
    .N       (N),
    .MAX_WAIT(N - 1)
) u_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);

// A waiting requester is passed by at most one full streak of every other requester
bind sk_wrr_arb sk_arb_chk #(
    .N       (N),
    .MAX_WAIT((N - 1) * ((1 << WEIGHT_WIDTH) - 1))
) u_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);

bind sk_delay sk_delay_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_delay_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data)
);

bind sk_ram_sp sk_ram_chk #(
    .DEPTH        (DEPTH),
    .ADDRESS_WIDTH(AddressWidth)
) u_ram_chk (
    .clk    (clk),
    .enable (enable),
    .address(address)
);

bind sk_ram_1r1w sk_ram_chk #(
    .DEPTH        (DEPTH),
    .ADDRESS_WIDTH(AddressWidth)
) u_write_chk (
    .clk    (clk),
    .enable (write_enable),
    .address(write_address)
);

bind sk_ram_1r1w sk_ram_chk #(
    .DEPTH        (DEPTH),
    .ADDRESS_WIDTH(AddressWidth)
) u_read_chk (
    .clk    (clk),
    .enable (read_enable),
    .address(read_address)
);
