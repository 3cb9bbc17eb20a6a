// Inner half cover points

module rsc_inner_sched_cov
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    start,
    input logic                                    done,
    input logic [S-1:0][STEPS-1:0]                 step_valid,
    input logic [S-1:0][STEPS-1:0]                 step_first,
    input logic [S-1:0][STEPS-1:0]                 step_known,
    input logic [S-1:0][STEPS-1:0]                 step_end,
    input llr_t [S-1:0][STEPS-1:0]                 step_b,
    input logic [S-1:0][STEPS-1:0][SISO_TAG_W-1:0] step_tag
);

  logic       [S-1:0]            owned_seen;
  logic       [S-1:0]            all_erased;
  inner_tag_t [S-1:0][STEPS-1:0] tag;

  assign tag = step_tag;

  // Follow the owned channel values of every segment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_seen <= '0;
      all_erased <= '1;
    end else if (start) begin
      owned_seen <= '0;
      all_erased <= '1;
    end else begin
      for (int t = 0; t < S; t++) begin
        for (int k = 0; k < STEPS; k++) begin
          if (step_valid[t][k] && tag[t][k].owned) begin
            owned_seen[t] <= 1'b1;
            if (step_b[t][k] != '0) all_erased[t] <= 1'b0;
          end
        end
      end
    end
  end

  // A segment made entirely of erasures
  c_erased_segment :
  cover property (@(posedge clk) disable iff (!rst_n) done && |(owned_seen & all_erased));

  if (STEPS > 1) begin : g_steps
    logic [S-1:0] odd_before;
    logic [S-1:0] odd_now;
    logic [S-1:0] ended;
    logic [S-1:0] known_first;
    logic [S-1:0] known_second;
    logic [S-1:0] end_first;
    logic [S-1:0] end_second;

    // Count the steps of each lane's stream modulo two
    always_comb begin
      for (int t = 0; t < S; t++) begin
        odd_now[t] = ((|(step_valid[t] & step_first[t])) ? 1'b0 : odd_before[t]) ^ (^step_valid[t]);
        ended[t] = |(step_valid[t] & step_end[t]);
        known_first[t] = step_valid[t][0] && step_known[t][0];
        known_second[t] = step_valid[t] == 2'b10 && step_known[t][1];
        end_first[t] = step_valid[t] == 2'b01 && step_end[t][0];
        end_second[t] = step_valid[t][1] && step_end[t][1];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        odd_before <= '0;
      end else begin
        for (int t = 0; t < S; t++) begin
          if (|step_valid[t]) odd_before[t] <= odd_now[t];
        end
      end
    end

    // A lane's known start and its stream end on either step of a clock
    c_known_start_first :
    cover property (@(posedge clk) disable iff (!rst_n) |known_first);
    c_known_start_second :
    cover property (@(posedge clk) disable iff (!rst_n) |known_second);
    c_end_first :
    cover property (@(posedge clk) disable iff (!rst_n) |end_first);
    c_end_second :
    cover property (@(posedge clk) disable iff (!rst_n) |end_second);

    // A lane's stream of odd length
    c_odd_stream :
    cover property (@(posedge clk) disable iff (!rst_n) |(ended & odd_now));
  end

endmodule

bind rsc_inner_sched rsc_inner_sched_cov #(
    .S    (S),
    .STEPS(STEPS)
) u_rsc_inner_sched_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .done      (done),
    .step_valid(step_valid),
    .step_first(step_first),
    .step_known(step_known),
    .step_end  (step_end),
    .step_b    (step_b),
    .step_tag  (step_tag)
);
