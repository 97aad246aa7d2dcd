module hsk_target
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type hbm_req_t = hsk_pkg::hbm_req_t,
    parameter type hbm_rsp_t = hsk_pkg::hbm_rsp_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // HBM AXI5 master
    output hbm_req_t                                       hbm_req_o,
    input  hbm_rsp_t                                       hbm_rsp_i,
    // element queues from rx
    input  logic                                           rd_elem_valid_i,
    input  tgt_rd_elem_t                                   rd_elem_i,
    input  logic                                           wr_elem_valid_i,
    input  tgt_wr_elem_t                                   wr_elem_i,
    input  logic                                           fend_valid_i,
    input  tgt_fend_t                                      fend_i,
    output tgt_rsv_t                                       rsv_o,
    // landing buffer in rx (data on the next cycle after ready)
    output logic                                           land_rd_valid_o,
    output logic           [LandLineW-1:0]                 land_rd_line_o,
    input  logic                                           land_rd_ready_i,
    input  land_line_t                                     land_rd_data_i,
    // responses to tx and response data buffer reads (data on the next cycle)
    output logic                                           rsp_valid_o,
    input  logic                                           rsp_ready_i,
    output rsp_desc_t                                      rsp_o,
    input  logic           [SlotsPerBlock-1:0]             rsb_rd_valid_i,
    input  logic           [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit_i,
    output logic           [SlotsPerBlock-1:0][   SlotW-1:0] rsb_rd_data_o,
    input  logic                                           rsp_release_valid_i,
    input  logic           [RspUnitW-1:0]                  rsp_release_unit_i,
    // session restarts
    input  logic                                           sess_restart_valid_i,
    input  logic           [PeerW-1:0]                     sess_restart_peer_i,
    // guard epochs and faults
    output logic           [2**EpochW-1:0]                 epoch_busy_o,
    output logic                                           guard_fault_valid_o,
    output fault_t                                         guard_fault_o
);
endmodule
