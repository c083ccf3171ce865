module rpe_axil_slave (
    input logic clk,
    input logic rst_n,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // register side
    output logic        wr_fire,
    output logic [11:0] wr_addr,
    output logic [31:0] wr_data,
    input  logic        wr_done,
    input  logic        wr_error,
    input  logic        rd_hold,
    output logic [11:0] rd_addr,
    input  logic [31:0] rd_data,
    input  logic        rd_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic        live;
  logic        aw_held;
  logic [11:0] aw_addr_q;
  logic        w_held;
  logic [31:0] w_data_q;
  logic        wr_pending;
  logic        bvalid_q;
  logic [ 1:0] bresp_q;
  logic        rvalid_q;
  logic [31:0] rdata_q;
  logic [ 1:0] rresp_q;
  logic        rd_fire;
  logic        aw_accept;
  logic        w_accept;
  logic        write_idle;

  /* verilator lint_off UNUSEDSIGNAL */
  // every write is a full word
  logic [ 3:0] unused_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_wstrb = s_axil_wstrb;

  // ready from the cycle after rst_n is sampled high, never in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // write channel
  assign write_idle     = live && !wr_pending && !bvalid_q;
  assign s_axil_awready = write_idle && !aw_held;
  assign s_axil_wready  = write_idle && !w_held;
  assign aw_accept      = s_axil_awvalid && s_axil_awready;
  assign w_accept       = s_axil_wvalid && s_axil_wready;

  assign wr_fire        = (aw_held || aw_accept) && (w_held || w_accept);
  assign wr_addr        = aw_held ? aw_addr_q : s_axil_awaddr;
  assign wr_data        = w_held ? w_data_q : s_axil_wdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held    <= 1'b0;
      w_held     <= 1'b0;
      wr_pending <= 1'b0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RESP_OKAY;
    end else begin
      if (wr_fire) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
      end else begin
        if (aw_accept) begin
          aw_held <= 1'b1;
        end
        if (w_accept) begin
          w_held <= 1'b1;
        end
      end

      if (wr_fire && !wr_done) begin
        wr_pending <= 1'b1;
      end else if (wr_done) begin
        wr_pending <= 1'b0;
      end

      if (wr_done) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept && !wr_fire) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_accept && !wr_fire) begin
      w_data_q <= s_axil_wdata;
    end
  end

  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  // read channel
  assign s_axil_arready = live && !rvalid_q && !rd_hold;
  assign rd_fire        = s_axil_arvalid && s_axil_arready;
  assign rd_addr        = s_axil_araddr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rresp_q  <= RESP_OKAY;
      rdata_q  <= '0;
    end else if (rd_fire) begin
      rvalid_q <= 1'b1;
      rresp_q  <= rd_error ? RESP_SLVERR : RESP_OKAY;
      rdata_q  <= rd_data;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp  = rresp_q;
  assign s_axil_rdata  = rdata_q;

endmodule
