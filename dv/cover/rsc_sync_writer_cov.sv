// Frame writer cover points

module rsc_sync_writer_cov
  import rsc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  event_valid,
    input logic                  pending_next,
    input logic                  reached,
    input sync_event_t           held,
    input logic                  padding,
    input logic                  apply,
    input sync_event_t           applied,
    input logic        [N_W-1:0] capture_n
);

  // Two events queued, and a loss reached with a capture behind it
  c_event_queued :
  cover property (@(posedge clk) disable iff (!rst_n) pending_next);
  c_loss_then_capture :
  cover property (@(posedge clk) disable iff (!rst_n) reached && held.loss && pending_next);

  // New event decided in the step that reaches the head
  c_event_on_reach :
  cover property (@(posedge clk) disable iff (!rst_n) reached && event_valid);

  // Frame closed early, then the next frame's attributes taken
  c_pad_then_capture :
  cover property (@(posedge clk) disable iff (!rst_n) padding && apply && applied.capture);
  c_pad_longer_n :
  cover property (@(posedge clk) disable iff (!rst_n)
      padding && apply && applied.capture && applied.n > capture_n);
  c_pad_shorter_n :
  cover property (@(posedge clk) disable iff (!rst_n)
      padding && apply && applied.capture && applied.n < capture_n);

endmodule

bind rsc_sync_writer rsc_sync_writer_cov u_rsc_sync_writer_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .event_valid (event_valid),
    .pending_next(pending_next),
    .reached     (reached),
    .held        (held),
    .padding     (state == WR_PAD),
    .apply       (apply),
    .applied     (applied),
    .capture_n   (capture_n)
);
