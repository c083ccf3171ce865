module rpe_epoch_formal
  import rpe_pkg::*;
(
    input logic clk,
    input logic advance,

    // register writes, free within the three addresses below
    input logic        write_request,
    input logic [ 1:0] write_select,
    input logic [31:0] write_data,

    // admissions, free in unstalled cycles
    input logic [SEGMENTS-1:0] admit
);

  // a packet leaves its lane this many unstalled cycles after its admission
  localparam int LANE_EXIT = LAT_HEAD + LAT_LANE;

  // reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // one write at a time, held until accepted
  logic        awvalid;
  logic        wvalid;
  logic [11:0] write_address;
  logic [31:0] write_word;
  logic        awready;
  logic        wready;
  logic        bvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
    end else if (!awvalid && !wvalid && !bvalid && write_request) begin
      awvalid    <= 1'b1;
      wvalid     <= 1'b1;
      write_word <= write_data;
      unique case (write_select)
        2'd0:    write_address <= REG_COMMIT;
        2'd1:    write_address <= REG_TBL_CMD;
        default: write_address <= REG_TBL_DATA;
      endcase
    end else begin
      if (awready) awvalid <= 1'b0;
      if (wready) wvalid <= 1'b0;
    end
  end

  assume property (@(posedge clk) advance || !(|admit));

  // packets in the lanes, leaving exactly LANE_EXIT unstalled cycles after admission
  typedef struct packed {
    logic [SEGMENTS-1:0] valid;
    logic                epoch;
  } flight_t;

  rpe_tbl_if tbl_if ();
  rpe_prof_if prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_match_if match_if[MATCH_LANES] ();
  rpe_report_if report_if[LANES] ();

  flight_t [LANE_EXIT-1:0] flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= '0;
    end else if (advance) begin
      flight <= {flight[LANE_EXIT-2:0], flight_t'({admit, epoch_if.active})};
    end
  end

  assign epoch_if.admit        = admit;
  assign epoch_if.admit_epoch  = epoch_if.active;
  assign epoch_if.depart       = advance ? flight[LANE_EXIT-1].valid : '0;
  assign epoch_if.depart_epoch = {SEGMENTS{flight[LANE_EXIT-1].epoch}};

  for (genvar i = 0; i < MATCH_LANES; i++) begin : g_match
    assign match_if[i].req = '0;
  end

  for (genvar i = 0; i < LANES; i++) begin : g_report
    assign report_if[i].report = '0;
  end

  logic        arready;
  logic        rvalid;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic [ 1:0] bresp;
  logic        irq;

  rpe_cfg dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (write_address),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (write_word),
      .s_axil_wstrb  (4'hf),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(arready),
      .s_axil_araddr ('0),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .irq           (irq),
      .tbl           (tbl_if.cfg),
      .prof          (prof_if.cfg),
      .epoch         (epoch_if.cfg),
      .advance       (advance),
      .report        (report_if),
      .tx_start      ('0),
      .rx_dropped    ('0),
      .rx_truncated  ('0),
      .rx_stray      ('0)
  );

  rpe_match_bank u_match_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .tbl  (tbl_if.bank),
      .lane (match_if)
  );

  // an epoch is in use while it has packets in the lanes, admits or is about to admit
  logic       [EPOCHS-1:0] in_use;
  logic                    store;
  logic                    image_changed;
  entry_tag_t              old_tag;
  entry_tag_t              new_tag;

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      in_use[e] = (epoch_if.active == 1'(e)) || (dut.active == 1'(e));
      for (int age = 0; age < LANE_EXIT; age++) begin
        in_use[e] |= (|flight[age].valid) && (flight[age].epoch == 1'(e));
      end
    end
  end

  assign store         = started && dut.u_table.store;
  assign image_changed = dut.u_table.old_image_q != dut.u_table.new_image;
  assign old_tag       = dut.u_table.old_tag_q;
  assign new_tag       = dut.u_table.new_tag;

  // an entry that an epoch in use can see never changes for that epoch
  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    assert property (@(posedge clk) !store || !in_use[e] ||
                     !(old_tag.member[e] || old_tag.member_check[e] || new_tag.member[e] ||
                       new_tag.member_check[e]) ||
                     (!image_changed && (new_tag.member[e] == old_tag.member[e]) &&
                      (new_tag.member_check[e] == old_tag.member_check[e]) &&
                      (new_tag.parity == old_tag.parity)));
  end

endmodule
