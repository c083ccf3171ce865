module rpe_epoch_ctrl
  import rpe_pkg::*;
#(
    parameter int INFLIGHT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic commit,
    output logic active,
    output logic drain_busy,

    output logic                admit_active,
    input  logic [SEGMENTS-1:0] admit,
    input  logic                admit_epoch,
    input  logic [SEGMENTS-1:0] depart,
    input  logic [SEGMENTS-1:0] depart_epoch,

    output logic [EPOCHS-1:0][INFLIGHT_W-1:0] inflight
);

  // cycles from the commit to the first admission it governs, minus one
  localparam int FLIP_DELAY = 3;
  localparam int COUNT_W = $clog2(SEGMENTS + 1);

  logic [FLIP_DELAY-1:0] flip;
  logic                  drain_q;
  logic                  flip_reached;
  logic                  old_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      flip   <= '0;
    end else begin
      if (commit) begin
        active <= !active;
      end
      flip <= {flip[FLIP_DELAY-2:0], active};
    end
  end

  // the register shows the new epoch from c+1, admissions follow from c+4
  assign admit_active = flip[FLIP_DELAY-1];

  // in-flight packets per epoch
  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    logic [COUNT_W-1:0] admits;
    logic [COUNT_W-1:0] departs;

    always_comb begin
      admits  = '0;
      departs = '0;
      for (int s = 0; s < SEGMENTS; s++) begin
        admits  = admits + COUNT_W'(admit[s] && (admit_epoch == 1'(e)));
        departs = departs + COUNT_W'(depart[s] && (depart_epoch[s] == 1'(e)));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight[e] <= '0;
      end else begin
        inflight[e] <= inflight[e] + INFLIGHT_W'(admits) - INFLIGHT_W'(departs);
      end
    end
  end

  // drain of the epoch that was active before the last commit
  assign flip_reached = (admit_active == active);
  assign old_empty    = (inflight[!active] == '0);
  assign drain_busy   = drain_q && !(flip_reached && old_empty);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (commit) begin
      drain_q <= 1'b1;
    end else begin
      drain_q <= drain_busy;
    end
  end

endmodule
