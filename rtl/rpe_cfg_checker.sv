module rpe_cfg_checker
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        awvalid,
    input logic        awready,
    input logic [11:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [11:0] araddr,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,

    input logic                     commit,
    input logic                     active,
    input logic                     drain_busy,
    input logic                     busy,
    input logic                     cmd_busy,
    input logic                     table_write,
    input logic                     admit_active,
    input logic [SEGMENTS-1:0]      admit,
    input logic                     admit_epoch,
    input logic [SEGMENTS-1:0]      depart,
    input logic [SEGMENTS-1:0]      depart_epoch,
    input logic [  EPOCHS-1:0][7:0] inflight
);

  // reset
  property p_quiet_in_reset;
    @(posedge clk) !rst_n |=> !awready && !wready && !arready && !bvalid && !rvalid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);

  // response channels hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rresp
  ) && $stable(
      rdata
  ));

  // one transaction of each kind at a time
  a_no_write_while_responding :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !awready && !wready);
  a_no_read_while_responding :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !arready);

  // a commit reaches admission four cycles after its write
  a_commit_flips_register :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> active != $past(active));
  a_commit_holds_admission :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> admit_active == $past(
      admit_active
  ) ##1 admit_active == $past(
      admit_active, 2
  ) ##1 admit_active == $past(
      admit_active, 3
  ));
  a_commit_reaches_admission :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ##4 admit_active != $past(
      admit_active, 4
  ));
  a_admission_follows_register :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      admit_active
  ) |-> admit_active == $past(
      active, 3
  ));

  // nothing changes the tables or the epoch while the drain runs
  a_commit_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !busy);
  a_drain_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> drain_busy [* 3]);
  a_table_write_not_draining :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> !drain_busy);
  a_admission_in_active_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) admit != '0 |-> admit_epoch == admit_active);
  a_commands_block_reads :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy |-> !arready);

  // in-flight counts never wrap
  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    logic [1:0] departs;
    logic [1:0] admits;

    assign departs = 2'(depart[0] && (depart_epoch[0] == 1'(e)))
                   + 2'(depart[1] && (depart_epoch[1] == 1'(e)));
    assign admits = (admit_epoch == 1'(e)) ? 2'(admit[0]) + 2'(admit[1]) : 2'd0;

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) 8'(departs) <= inflight[e] + 8'(admits));
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) inflight[e] <= 8'(2 * (LATENCY + 8)));
  end

  // drain end
  logic [7:0] old_count;

  assign old_count = active ? inflight[0] : inflight[1];

  a_drain_ends_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(drain_busy) |-> old_count == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  // handshake payloads kept for waveform context
  logic unused;
  assign unused = ^{awvalid, awaddr, wvalid, wdata, arvalid, araddr};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind rpe_cfg rpe_cfg_checker u_cfg_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .awvalid     (s_axil_awvalid),
    .awready     (s_axil_awready),
    .awaddr      (s_axil_awaddr),
    .wvalid      (s_axil_wvalid),
    .wready      (s_axil_wready),
    .wdata       (s_axil_wdata),
    .bvalid      (s_axil_bvalid),
    .bready      (s_axil_bready),
    .bresp       (s_axil_bresp),
    .arvalid     (s_axil_arvalid),
    .arready     (s_axil_arready),
    .araddr      (s_axil_araddr),
    .rvalid      (s_axil_rvalid),
    .rready      (s_axil_rready),
    .rdata       (s_axil_rdata),
    .rresp       (s_axil_rresp),
    .commit      (commit),
    .active      (active),
    .drain_busy  (drain_busy),
    .busy        (busy),
    .cmd_busy    (cmd_busy),
    .table_write (tbl.wr_en),
    .admit_active(epoch.active),
    .admit       (epoch.admit),
    .admit_epoch (epoch.admit_epoch),
    .depart      (epoch.depart),
    .depart_epoch(epoch.depart_epoch),
    .inflight    (inflight)
);
