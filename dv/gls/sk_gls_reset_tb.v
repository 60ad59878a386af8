// Reset from X on the netlist
`timescale 1ns / 1ps

module sk_gls_reset_tb;
  localparam real PERIOD = 2.778;
  localparam ID_VALUE = 32'h534B5041;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [11:0] apb_paddr = 12'h000;
  reg [31:0] apb_pwdata = 32'h0;
  reg [3:0] apb_pstrb = 4'h0;
  reg [2:0] apb_pprot = 3'h0;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;

  wire [3:0] axi_r0_arid;
  wire [63:0] axi_r0_araddr;
  wire [7:0] axi_r0_arlen;
  wire [2:0] axi_r0_arsize;
  wire [1:0] axi_r0_arburst;
  wire axi_r0_arlock;
  wire [3:0] axi_r0_arcache;
  wire [2:0] axi_r0_arprot;
  wire axi_r0_arvalid;
  wire axi_r0_rready;

  wire [3:0] axi_r1_arid;
  wire [63:0] axi_r1_araddr;
  wire [7:0] axi_r1_arlen;
  wire [2:0] axi_r1_arsize;
  wire [1:0] axi_r1_arburst;
  wire axi_r1_arlock;
  wire [3:0] axi_r1_arcache;
  wire [2:0] axi_r1_arprot;
  wire axi_r1_arvalid;
  wire axi_r1_rready;

  wire [3:0] axi_w_awid;
  wire [63:0] axi_w_awaddr;
  wire [7:0] axi_w_awlen;
  wire [2:0] axi_w_awsize;
  wire [1:0] axi_w_awburst;
  wire axi_w_awlock;
  wire [3:0] axi_w_awcache;
  wire [2:0] axi_w_awprot;
  wire axi_w_awvalid;
  wire [511:0] axi_w_wdata;
  wire [63:0] axi_w_wstrb;
  wire axi_w_wlast;
  wire axi_w_wvalid;
  wire axi_w_bready;

  wire irq;

  // Idle memory, ready for every address and data beat
  sk_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_r0_arid(axi_r0_arid),
      .axi_r0_araddr(axi_r0_araddr),
      .axi_r0_arlen(axi_r0_arlen),
      .axi_r0_arsize(axi_r0_arsize),
      .axi_r0_arburst(axi_r0_arburst),
      .axi_r0_arlock(axi_r0_arlock),
      .axi_r0_arcache(axi_r0_arcache),
      .axi_r0_arprot(axi_r0_arprot),
      .axi_r0_arvalid(axi_r0_arvalid),
      .axi_r0_arready(1'b1),
      .axi_r0_rid(4'h0),
      .axi_r0_rdata(512'h0),
      .axi_r0_rresp(2'b00),
      .axi_r0_rlast(1'b0),
      .axi_r0_rvalid(1'b0),
      .axi_r0_rready(axi_r0_rready),
      .axi_r1_arid(axi_r1_arid),
      .axi_r1_araddr(axi_r1_araddr),
      .axi_r1_arlen(axi_r1_arlen),
      .axi_r1_arsize(axi_r1_arsize),
      .axi_r1_arburst(axi_r1_arburst),
      .axi_r1_arlock(axi_r1_arlock),
      .axi_r1_arcache(axi_r1_arcache),
      .axi_r1_arprot(axi_r1_arprot),
      .axi_r1_arvalid(axi_r1_arvalid),
      .axi_r1_arready(1'b1),
      .axi_r1_rid(4'h0),
      .axi_r1_rdata(512'h0),
      .axi_r1_rresp(2'b00),
      .axi_r1_rlast(1'b0),
      .axi_r1_rvalid(1'b0),
      .axi_r1_rready(axi_r1_rready),
      .axi_w_awid(axi_w_awid),
      .axi_w_awaddr(axi_w_awaddr),
      .axi_w_awlen(axi_w_awlen),
      .axi_w_awsize(axi_w_awsize),
      .axi_w_awburst(axi_w_awburst),
      .axi_w_awlock(axi_w_awlock),
      .axi_w_awcache(axi_w_awcache),
      .axi_w_awprot(axi_w_awprot),
      .axi_w_awvalid(axi_w_awvalid),
      .axi_w_awready(1'b1),
      .axi_w_wdata(axi_w_wdata),
      .axi_w_wstrb(axi_w_wstrb),
      .axi_w_wlast(axi_w_wlast),
      .axi_w_wvalid(axi_w_wvalid),
      .axi_w_wready(1'b1),
      .axi_w_bid(4'h0),
      .axi_w_bresp(2'b00),
      .axi_w_bvalid(1'b0),
      .axi_w_bready(axi_w_bready),
      .irq(irq)
  );

  always #(PERIOD / 2) clk = ~clk;

  integer reset_cycles;
  integer check_cycles;
  integer lanes;
  integer max_head_dim;
  integer max_bursts;
  integer btc_entries;
  integer cycle = 0;
  integer failures = 0;
  integer checked = 0;
  reg in_reset = 1'b1;
  integer release_cycle = -1;
  reg [31:0] params_value;

  // Control outputs, in the order of the list printed at the start
  localparam CONTROLS = 10;
  wire [CONTROLS-1:0] control = {
    axi_r0_arvalid,
    axi_r0_rready,
    axi_r1_arvalid,
    axi_r1_rready,
    axi_w_awvalid,
    axi_w_wvalid,
    axi_w_bready,
    apb_pready,
    apb_pslverr,
    irq
  };

  // Value each control output must have with no access and no job, X for any known value
  // The flops leave their reset state at the first edge that samples rst_n high, so RREADY
  // and BREADY may still be low in the cycle in which rst_n rises.
  wire [CONTROLS-1:0] expect_in_reset = 10'b00000000x0;
  wire [CONTROLS-1:0] expect_at_release = 10'b0x0x00x000;
  wire [CONTROLS-1:0] expect_after_reset = {1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'bx, 1'bx, 1'b0};

  integer x_count[0:CONTROLS-1];
  integer value_count[0:CONTROLS-1];
  integer first_x[0:CONTROLS-1];
  integer index;

  // Data outputs, X allowed while their channel is idle
  integer idle_x_ar0 = 0;
  integer idle_x_ar1 = 0;
  integer idle_x_aw = 0;
  integer idle_x_w = 0;
  integer idle_x_prdata = 0;

  function [8*16-1:0] name_of(input integer position);
    case (position)
      0: name_of = "axi_r0_arvalid";
      1: name_of = "axi_r0_rready";
      2: name_of = "axi_r1_arvalid";
      3: name_of = "axi_r1_rready";
      4: name_of = "axi_w_awvalid";
      5: name_of = "axi_w_wvalid";
      6: name_of = "axi_w_bready";
      7: name_of = "apb_pready";
      8: name_of = "apb_pslverr";
      default: name_of = "irq";
    endcase
  endfunction

  task fail(input [8*96-1:0] message);
    begin
      $display("gls-reset: cycle %0d: %0s", cycle, message);
      failures = failures + 1;
    end
  endtask

  // Check every control output against the expected value of this phase
  task check_controls;
    reg [CONTROLS-1:0] expected;
    begin
      expected = in_reset ? expect_in_reset : cycle == release_cycle ? expect_at_release : expect_after_reset;
      checked = checked + 1;
      if (cycle == release_cycle)
        $display("gls-reset: cycle %0d: first cycle with rst_n high, control outputs read %b", cycle, control);
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (control[CONTROLS-1-index] !== 1'b0 && control[CONTROLS-1-index] !== 1'b1) begin
          if (x_count[index] == 0) begin
            first_x[index] = cycle;
            $display("gls-reset: cycle %0d: %0s is %b%0s", cycle, name_of(index), control[CONTROLS-1-index],
                     in_reset ? " during reset" : " after reset");
          end
          x_count[index] = x_count[index] + 1;
        end else if (expected[CONTROLS-1-index] !== 1'bx && control[CONTROLS-1-index] !== expected[CONTROLS-1-index]) begin
          if (value_count[index] == 0)
            $display("gls-reset: cycle %0d: %0s is %b, %b expected%0s", cycle, name_of(index),
                     control[CONTROLS-1-index], expected[CONTROLS-1-index], in_reset ? " during reset" : " after reset");
          value_count[index] = value_count[index] + 1;
        end
      end
    end
  endtask

  // Check the payload of a channel whose VALID is high, and count X while it is idle
  task check_payload;
    begin
      if (axi_r0_arvalid === 1'b1) begin
        if (^{axi_r0_arid, axi_r0_araddr, axi_r0_arlen, axi_r0_arsize, axi_r0_arburst, axi_r0_arlock, axi_r0_arcache, axi_r0_arprot} === 1'bx)
          fail("read port 0 address with X while arvalid is high");
      end else if (^{axi_r0_arid, axi_r0_araddr, axi_r0_arlen, axi_r0_arsize, axi_r0_arburst, axi_r0_arlock, axi_r0_arcache, axi_r0_arprot} === 1'bx)
        idle_x_ar0 = idle_x_ar0 + 1;
      if (axi_r1_arvalid === 1'b1) begin
        if (^{axi_r1_arid, axi_r1_araddr, axi_r1_arlen, axi_r1_arsize, axi_r1_arburst, axi_r1_arlock, axi_r1_arcache, axi_r1_arprot} === 1'bx)
          fail("read port 1 address with X while arvalid is high");
      end else if (^{axi_r1_arid, axi_r1_araddr, axi_r1_arlen, axi_r1_arsize, axi_r1_arburst, axi_r1_arlock, axi_r1_arcache, axi_r1_arprot} === 1'bx)
        idle_x_ar1 = idle_x_ar1 + 1;
      if (axi_w_awvalid === 1'b1) begin
        if (^{axi_w_awid, axi_w_awaddr, axi_w_awlen, axi_w_awsize, axi_w_awburst, axi_w_awlock, axi_w_awcache, axi_w_awprot} === 1'bx)
          fail("write address with X while awvalid is high");
      end else if (^{axi_w_awid, axi_w_awaddr, axi_w_awlen, axi_w_awsize, axi_w_awburst, axi_w_awlock, axi_w_awcache, axi_w_awprot} === 1'bx)
        idle_x_aw = idle_x_aw + 1;
      if (axi_w_wvalid === 1'b1) begin
        if (^{axi_w_wstrb, axi_w_wlast} === 1'bx) fail("wstrb or wlast with X while wvalid is high");
      end else if (^{axi_w_wdata, axi_w_wstrb, axi_w_wlast} === 1'bx)
        idle_x_w = idle_x_w + 1;
      if (apb_pready !== 1'b1 && ^apb_prdata === 1'bx) idle_x_prdata = idle_x_prdata + 1;
    end
  endtask

  // Sample just before each rising edge, drive a quarter period after it
  always @(posedge clk) begin
    #(PERIOD * 3 / 4);
    if (cycle > 0) begin
      check_controls;
      check_payload;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  task next_cycle;
    begin
      @(posedge clk);
      #(PERIOD / 4);
    end
  endtask

  // Read one register with one wait state and compare data and PSLVERR
  task apb_read(input [11:0] address, input [31:0] expected, input expected_error, input [8*16-1:0] label);
    integer waited;
    begin
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = address;
      next_cycle;
      apb_penable = 1'b1;
      #(PERIOD / 2);
      if (apb_pready !== 1'b0) fail("PREADY is not low in the first access cycle");
      waited = 0;
      next_cycle;
      #(PERIOD / 2);
      while (apb_pready !== 1'b1 && waited < 8) begin
        waited = waited + 1;
        next_cycle;
        #(PERIOD / 2);
      end
      if (apb_pready !== 1'b1) fail("PREADY not high within 8 access cycles");
      else if (waited != 0) fail("more than one wait state");
      if (apb_pslverr !== expected_error || apb_prdata !== expected) begin
        $display("gls-reset: cycle %0d: %0s at 0x%03h reads %h with PSLVERR %b, %h with PSLVERR %b expected",
                 cycle, label, address, apb_prdata, apb_pslverr, expected, expected_error);
        failures = failures + 1;
      end else
        $display("gls-reset: cycle %0d: %0s at 0x%03h reads %h with PSLVERR %b", cycle, label, address, apb_prdata,
                 apb_pslverr);
      next_cycle;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
    end
  endtask

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 200;
    if (!$value$plusargs("sk_lanes=%d", lanes)) lanes = 512;
    if (!$value$plusargs("sk_max_head_dim=%d", max_head_dim)) max_head_dim = 256;
    if (!$value$plusargs("sk_max_bursts=%d", max_bursts)) max_bursts = 8;
    if (!$value$plusargs("sk_btc_entries=%d", btc_entries)) btc_entries = 256;
    params_value = $clog2(lanes) | ($clog2(max_head_dim) << 8) | (max_bursts << 16) | ($clog2(btc_entries) << 24);
    for (index = 0; index < CONTROLS; index = index + 1) begin
      x_count[index] = 0;
      value_count[index] = 0;
    end
    $display("gls-reset: rst_n low for %0d cycles, then %0d cycles checked", reset_cycles, check_cycles);
    $display("gls-reset: control outputs %0s", "axi_r0_arvalid axi_r0_rready axi_r1_arvalid axi_r1_rready axi_w_awvalid axi_w_wvalid axi_w_bready apb_pready apb_pslverr irq");

    // Report what the block shows before its first clock edge
    #(PERIOD / 4);
    $display("gls-reset: before the first edge the control outputs read %b", control);

    // Hold reset, then release it with an APB read in the first cycle
    repeat (reset_cycles) next_cycle;
    in_reset = 1'b0;
    release_cycle = cycle;
    rst_n = 1'b1;
    apb_read(12'h000, ID_VALUE, 1'b0, "ID");
    apb_read(12'h004, params_value, 1'b0, "PARAMS");
    apb_read(12'h00C, 32'h1, 1'b0, "STATUS");
    apb_read(12'h008, 32'h0, 1'b0, "CTRL");
    apb_read(12'h020, 32'h0, 1'b0, "IRQ_STATUS");
    apb_read(12'h11C, 32'h8, 1'b0, "ring 0 STATUS");
    apb_read(12'h030, 32'h0, 1'b0, "ERR_SLOT");
    apb_read(12'h034, 32'h0, 1'b1, "unmapped");

    // Idle until the end of the check
    while (cycle < reset_cycles + check_cycles) next_cycle;
    #(PERIOD / 2);

    for (index = 0; index < CONTROLS; index = index + 1) begin
      if (x_count[index] != 0) begin
        $display("gls-reset: X on %0s in %0d of %0d sampled cycles, first at cycle %0d", name_of(index), x_count[index],
                 checked, first_x[index]);
        failures = failures + 1;
      end
      if (value_count[index] != 0) begin
        $display("gls-reset: %0s at a wrong value in %0d of %0d sampled cycles", name_of(index), value_count[index], checked);
        failures = failures + 1;
      end
    end
    $display("gls-reset: cycles with X on an idle channel: AR0 %0d, AR1 %0d, AW %0d, W %0d, PRDATA %0d (allowed)",
             idle_x_ar0, idle_x_ar1, idle_x_aw, idle_x_w, idle_x_prdata);
    if (failures == 0) begin
      $display("gls-reset: PASS, %0d cycles sampled, no X on a control output", checked);
      $finish;
    end
    $display("gls-reset: FAIL, %0d failures", failures);
    $fatal(1);
  end
endmodule
