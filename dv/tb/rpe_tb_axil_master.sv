module rpe_tb_axil_master
  import rpe_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic        s_axil_awvalid,
    input  logic        s_axil_awready,
    output logic [11:0] s_axil_awaddr,
    output logic        s_axil_wvalid,
    input  logic        s_axil_wready,
    output logic [31:0] s_axil_wdata,
    output logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_bvalid,
    output logic        s_axil_bready,
    input  logic [ 1:0] s_axil_bresp,
    output logic        s_axil_arvalid,
    input  logic        s_axil_arready,
    output logic [11:0] s_axil_araddr,
    input  logic        s_axil_rvalid,
    output logic        s_axil_rready,
    input  logic [31:0] s_axil_rdata,
    input  logic [ 1:0] s_axil_rresp
);

  // fast mode drives address and data together and keeps the response ready high
  bit fast = 0;

  int writes_open;
  int reads_open;
  logic b_held;
  logic [1:0] b_saved;
  logic r_held;
  logic [33:0] r_saved;

  // at_once drives the request from the current negative edge instead of the next one
  task automatic write_request(input logic [11:0] address, input logic [31:0] data,
                               output longint effect_cycle, input bit at_once = 0);
    int order = fast ? 0 : int'(rng_axil.below(3));
    int address_gap = fast ? 0 : int'(rng_axil.below(4));
    int data_gap = fast ? 0 : int'(rng_axil.below(4));
    bit address_done = 0;
    bit data_done = 0;
    longint address_cycle = 0;
    longint data_cycle = 0;

    if (!at_once) @(negedge clk);
    if (order != 2) begin
      s_axil_awvalid = 1'b1;
      s_axil_awaddr = address;
    end
    if (order != 1) begin
      s_axil_wvalid = 1'b1;
      s_axil_wdata = data;
      s_axil_wstrb = 4'(rng_axil.next());
    end
    forever begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        address_done = 1;
        address_cycle = cycle;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_done = 1;
        data_cycle = cycle;
        s_axil_wvalid <= 1'b0;
      end
      if (address_done && data_done) break;
      @(negedge clk);
      if (!address_done && !s_axil_awvalid) begin
        if (address_gap == 0) begin
          s_axil_awvalid = 1'b1;
          s_axil_awaddr = address;
        end else address_gap--;
      end
      if (!data_done && !s_axil_wvalid) begin
        if (data_gap == 0) begin
          s_axil_wvalid = 1'b1;
          s_axil_wdata = data;
          s_axil_wstrb = 4'(rng_axil.next());
        end else data_gap--;
      end
    end
    effect_cycle = (address_cycle > data_cycle) ? address_cycle : data_cycle;
    if (address == REG_COMMIT && data[0]) commit_add(effect_cycle);
    if (address == REG_PASS_CTRL) pass_add(effect_cycle, data[0]);
    note_progress();
  endtask

  task automatic write_response(input logic [11:0] address, input logic [31:0] data,
                                input longint effect_cycle, output logic [1:0] resp);
    forever begin
      @(negedge clk);
      s_axil_bready = fast || rng_axil.percent(70);
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        s_axil_bready <= 1'b0;
        break;
      end
    end
    if (address == REG_COMMIT && data[0] && resp != RESP_OKAY) commit_remove(effect_cycle);
    if (address == REG_PASS_CTRL && resp != RESP_OKAY) pass_remove(effect_cycle);
    note_progress();
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output logic [1:0] resp,
                       output longint effect_cycle);
    write_request(address, data, effect_cycle);
    write_response(address, data, effect_cycle, resp);
  endtask

  task automatic read_request(input logic [11:0] address, output longint accept_cycle,
                              input bit at_once = 0);
    if (!at_once) @(negedge clk);
    if (!fast) repeat (rng_axil.below(3)) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr = address;
    forever begin
      @(posedge clk);
      if (s_axil_arvalid && s_axil_arready) begin
        accept_cycle = cycle;
        s_axil_arvalid <= 1'b0;
        break;
      end
    end
    note_progress();
  endtask

  task automatic read_response(output logic [31:0] data, output logic [1:0] resp);
    forever begin
      @(negedge clk);
      s_axil_rready = fast || rng_axil.percent(70);
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        s_axil_rready <= 1'b0;
        break;
      end
    end
    note_progress();
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic [1:0] resp,
                      output longint accept_cycle);
    read_request(address, accept_cycle);
    read_response(data, resp);
  endtask

  // protocol checks
  always @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open <= 0;
      b_held <= 1'b0;
      r_held <= 1'b0;
    end else begin
      if (b_held && (!s_axil_bvalid || s_axil_bresp != b_saved))
        fail("write response changed before it was taken");
      if (r_held && (!s_axil_rvalid || {s_axil_rresp, s_axil_rdata} != r_saved))
        fail("read response changed before it was taken");
      b_held <= s_axil_bvalid && !s_axil_bready;
      b_saved <= s_axil_bresp;
      r_held <= s_axil_rvalid && !s_axil_rready;
      r_saved <= {s_axil_rresp, s_axil_rdata};
      if (s_axil_bvalid && writes_open == 0)
        fail("write response without an accepted write");
      if (s_axil_rvalid && reads_open == 0) fail("read response without an accepted read");
      writes_open <= writes_open + int'(s_axil_awvalid && s_axil_awready)
                     - int'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + int'(s_axil_arvalid && s_axil_arready)
                    - int'(s_axil_rvalid && s_axil_rready);
    end
  end

  initial begin
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
  end

endmodule
