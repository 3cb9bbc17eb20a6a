// Output packer layout top

module rsc_out_packer_pnr
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_LARGE,
    parameter int unsigned DEC_DEPTH = (N_MAX / S + DEC_WORD_W - 1) / DEC_WORD_W,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned DEC_ADDR_W = (DEC_DEPTH > 1) ? $clog2(DEC_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input  logic                                      start,
    input  logic                                      kill,
    input  logic                                      compare,
    input  logic                                      buffer,
    input  logic      [       K_W-1:0]                k,
    input  crc_len_e                                  crc_len,
    input  logic      [     S_MAX-1:0][   STEP_W-1:0] own_step,
    input  logic      [  CRC_COLS-1:0][CRC_MAX_W-1:0] crc_cols,
    input  logic      [AXI_ADDR_W-1:0]                out_addr,
    output logic                                      busy,
    output logic                                      done,
    output logic                                      crc_pass,
    output logic                                      changed,
    output logic                                      bus_err,
    output axi_resp_e                                 bus_resp,
    output logic      [AXI_ADDR_W-1:0]                bus_addr,

    // Decision memory reads
    output logic                  rd_req,
    output logic                  rd_both,
    output logic                  rd_buffer,
    output logic [    LANE_W-1:0] rd_bank,
    output logic [DEC_ADDR_W-1:0] rd_addr,
    input  logic [DEC_WORD_W-1:0] rd_data,
    input  logic [DEC_WORD_W-1:0] rd_data_other,
    input  logic                  rd_parity_err,
    input  logic                  rd_parity_err_other,

    // AXI write client
    output logic                       wr_req_valid,
    input  logic                       wr_req_ready,
    output logic      [AXI_ADDR_W-1:0] wr_req_addr,
    output logic      [           3:0] wr_req_len,
    output logic                       wr_data_valid,
    input  logic                       wr_data_ready,
    output logic      [AXI_DATA_W-1:0] wr_data,
    output logic      [AXI_STRB_W-1:0] wr_data_strb,
    output logic                       wr_data_last,
    input  logic                       wr_rsp_valid,
    input  logic                       wr_rsp_err,
    input  axi_resp_e                  wr_rsp_resp,

    // Parity errors
    output logic                  parity_err,
    output logic [AXI_ADDR_W-1:0] parity_addr
);

  rsc_out_packer #(
      .S        (S),
      .DEC_DEPTH(DEC_DEPTH)
  ) u_out_packer (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (start),
      .kill               (kill),
      .compare            (compare),
      .buffer             (buffer),
      .k                  (k),
      .crc_len            (crc_len),
      .own_step           (own_step),
      .crc_cols           (crc_cols),
      .out_addr           (out_addr),
      .busy               (busy),
      .done               (done),
      .crc_pass           (crc_pass),
      .changed            (changed),
      .bus_err            (bus_err),
      .bus_resp           (bus_resp),
      .bus_addr           (bus_addr),
      .rd_req             (rd_req),
      .rd_both            (rd_both),
      .rd_buffer          (rd_buffer),
      .rd_bank            (rd_bank),
      .rd_addr            (rd_addr),
      .rd_data            (rd_data),
      .rd_data_other      (rd_data_other),
      .rd_parity_err      (rd_parity_err),
      .rd_parity_err_other(rd_parity_err_other),
      .wr_req_valid       (wr_req_valid),
      .wr_req_ready       (wr_req_ready),
      .wr_req_addr        (wr_req_addr),
      .wr_req_len         (wr_req_len),
      .wr_data_valid      (wr_data_valid),
      .wr_data_ready      (wr_data_ready),
      .wr_data            (wr_data),
      .wr_data_strb       (wr_data_strb),
      .wr_data_last       (wr_data_last),
      .wr_rsp_valid       (wr_rsp_valid),
      .wr_rsp_err         (wr_rsp_err),
      .wr_rsp_resp        (wr_rsp_resp),
      .parity_err         (parity_err),
      .parity_addr        (parity_addr)
  );

endmodule
