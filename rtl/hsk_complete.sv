module hsk_complete
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = hsk_pkg::fab_req_t,
    parameter type fab_rsp_t = hsk_pkg::fab_rsp_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  csr_cfg_t                             cfg_i,
    // fabric R and B (only the R and B fields of fab_rsp_o are used)
    input  fab_req_t                             fab_req_i,
    output fab_rsp_t                             fab_rsp_o,
    // allocations from ingress
    input  logic                                 rd_alloc_valid_i,
    input  cpl_alloc_t                           rd_alloc_i,
    input  logic                                 wr_alloc_valid_i,
    input  cpl_alloc_t                           wr_alloc_i,
    // last W beat of each write or atomic
    input  logic                                 wdone_valid_i,
    input  logic       [WrTagW-1:0]              wdone_wtag_i,
    // grants (deadline start)
    input  logic                                 grant_fire_i,
    input  grant_t                               grant_i,
    // local errors
    input  logic                                 shaper_lerr_valid_i,
    input  cpl_lerr_t                            shaper_lerr_i,
    input  logic                                 tx_lerr_valid_i,
    input  cpl_lerr_t                            tx_lerr_i,
    // tags back to ingress
    output logic                                 tag_free_rd_valid_o,
    output logic       [RdTagW-1:0]              tag_free_rd_tag_o,
    output logic                                 tag_free_wr_valid_o,
    output logic       [WrTagW-1:0]              tag_free_wr_tag_o,
    // response elements from rx
    input  logic                                 rsp_hdr_valid_i,
    input  cpl_rsp_t                             rsp_hdr_i,
    output logic                                 rsp_hdr_ok_o,
    input  logic                                 rsp_fend_valid_i,
    input  logic                                 rsp_fend_accept_i,
    input  rdb_wr_t    [SlotsPerBlock-1:0]       rdb_wr_i,
    // session restarts
    input  logic                                 sess_restart_valid_i,
    input  logic       [PeerW-1:0]               sess_restart_peer_i,
    // fault log
    output logic                                 fault_valid_o,
    output fault_t                               fault_o
);
endmodule
