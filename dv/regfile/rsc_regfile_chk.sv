// Register file checker

module rsc_regfile_chk
  import rsc_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    apb_psel,
    input logic                                    apb_penable,
    input logic                                    apb_pwrite,
    input logic      [             APB_ADDR_W-1:0] apb_paddr,
    input logic      [             APB_DATA_W-1:0] apb_pwdata,
    input logic      [                        3:0] apb_pstrb,
    input logic                                    apb_pready,
    input logic                                    apb_pslverr,
    input logic                                    irq,
    input logic                                    job_active,
    input logic      [                  SLOTS-1:0] slot_busy,
    input slot_cfg_t [                  SLOTS-1:0] slot_shadow,
    input slot_cfg_t [                  SLOTS-1:0] slot_active,
    input logic      [                  SLOTS-1:0] slot_committed,
    input logic                                    outer_pending,
    input logic                                    inner_pending,
    input logic                                    outer_load,
    input logic                                    inner_load,
    input edge_t     [              EDGES_MAX-1:0] outer_rows,
    input edge_t     [              EDGES_MAX-1:0] inner_rows,
    input trellis_t                                trellis_outer,
    input trellis_t                                trellis_inner,
    input logic      [$clog2(ERR_LOG_DEPTH+1)-1:0] log_level
);

  // Request as sampled in the previous clock
  logic setup_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic request_held;
  logic access;

  always_ff @(posedge clk) begin
    setup_q  <= apb_psel && !apb_penable;
    paddr_q  <= apb_paddr;
    pwrite_q <= apb_pwrite;
    pwdata_q <= apb_pwdata;
    pstrb_q  <= apb_pstrb;
  end

  assign access = apb_psel && apb_penable;
  assign request_held = (apb_paddr == paddr_q) && (apb_pwrite == pwrite_q)
      && (!apb_pwrite || ((apb_pwdata == pwdata_q) && (apb_pstrb == pstrb_q)));

  // APB handshake
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> setup_q)
  else $error("APB access phase without a setup phase");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> request_held)
  else $error("APB request changed between setup and access");

  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> apb_pready)
  else $error("pready low out of reset");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> (!apb_pready && !irq))
  else $error("pready or irq high in reset");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> access)
  else $error("pslverr outside an access phase");

  // Previous state of the commits
  logic [SLOTS-1:0] slot_busy_q;
  slot_cfg_t [SLOTS-1:0] slot_shadow_q;
  slot_cfg_t [SLOTS-1:0] slot_active_q;
  logic outer_pending_q;
  logic inner_pending_q;
  edge_t [EDGES_MAX-1:0] outer_rows_q;
  edge_t [EDGES_MAX-1:0] inner_rows_q;
  trellis_t trellis_outer_q;
  trellis_t trellis_inner_q;
  logic job_active_q;

  always_ff @(posedge clk) begin
    slot_busy_q <= slot_busy;
    slot_shadow_q <= slot_shadow;
    slot_active_q <= slot_active;
    outer_pending_q <= outer_pending;
    inner_pending_q <= inner_pending;
    outer_rows_q <= outer_rows;
    inner_rows_q <= inner_rows;
    trellis_outer_q <= trellis_outer;
    trellis_inner_q <= trellis_inner;
    job_active_q <= job_active;
  end

  // Shadows stay put while their commit runs
  for (genvar n = 0; n < SLOTS; n++) begin : g_slot
    logic shadow_moved;
    logic active_moved;

    assign shadow_moved = (slot_shadow[n] != slot_shadow_q[n]);
    assign active_moved = (slot_active[n] != slot_active_q[n]);

    a_shadow_frozen :
    assert property (@(posedge clk) disable iff (!rst_n)
        (slot_busy[n] && slot_busy_q[n]) |-> !shadow_moved)
    else $error("slot %0d shadow changed during its commit", n);

    a_active_on_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_moved |-> (slot_busy_q[n] && slot_committed[n]))
    else $error("slot %0d active copy changed outside a commit", n);
  end

  // Rows stay put while their commit is pending
  logic outer_rows_moved;
  logic inner_rows_moved;
  logic outer_moved;
  logic inner_moved;

  assign outer_rows_moved = (outer_rows != outer_rows_q);
  assign inner_rows_moved = (inner_rows != inner_rows_q);
  assign outer_moved = (trellis_outer != trellis_outer_q);
  assign inner_moved = (trellis_inner != trellis_inner_q);

  a_outer_rows_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (outer_pending && outer_pending_q) |-> !outer_rows_moved)
  else $error("outer rows changed while a commit is pending");

  a_inner_rows_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inner_pending && inner_pending_q) |-> !inner_rows_moved)
  else $error("inner rows changed while a commit is pending");

  // Load pulses only end a pending commit
  a_outer_load_ends_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_load |-> (outer_pending_q && !outer_pending))
  else $error("outer table load without a pending commit");

  a_inner_load_ends_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      inner_load |-> (inner_pending_q && !inner_pending))
  else $error("inner table load without a pending commit");

  // Tables change only between jobs
  a_outer_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) outer_moved |-> !job_active_q)
  else $error("outer trellis changed while a job was in flight");

  a_inner_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) inner_moved |-> !job_active_q)
  else $error("inner trellis changed while a job was in flight");

  a_log_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(log_level) <= ERR_LOG_DEPTH)
  else $error("error log level out of range");

endmodule

bind rsc_regfile rsc_regfile_chk #(
    .SLOTS(SLOTS)
) u_regfile_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq(irq),
    .job_active(job_active),
    .slot_busy(slot_busy),
    .slot_shadow(slot_shadow),
    .slot_active(slot_active),
    .slot_committed(slot_committed),
    .outer_pending(outer_pending),
    .inner_pending(inner_pending),
    .outer_load(outer_load),
    .inner_load(inner_load),
    .outer_rows(outer_rows),
    .inner_rows(inner_rows),
    .trellis_outer(trellis_outer),
    .trellis_inner(trellis_inner),
    .log_level(log_level)
);
