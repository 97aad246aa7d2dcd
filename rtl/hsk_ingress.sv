module hsk_ingress
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = hsk_pkg::fab_req_t,
    parameter type fab_rsp_t = hsk_pkg::fab_rsp_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // fabric AR, AW and W (only the ready fields of fab_rsp_o are used)
    input  fab_req_t                                  fab_req_i,
    output fab_rsp_t                                  fab_rsp_o,
    // window table writes
    input  fab_win_wr_t                               win_wr_i,
    // shaper
    output logic                                      enq_valid_o,
    input  logic                                      enq_ready_i,
    output shp_enq_t                                  enq_o,
    output logic                                      wdone_valid_o,
    output logic        [WrTagW-1:0]                  wdone_wtag_o,
    // complete
    output logic                                      cpl_rd_alloc_valid_o,
    output cpl_alloc_t                                cpl_rd_alloc_o,
    output logic                                      cpl_wr_alloc_valid_o,
    output cpl_alloc_t                                cpl_wr_alloc_o,
    input  logic                                      tag_free_rd_valid_i,
    input  logic        [RdTagW-1:0]                  tag_free_rd_tag_i,
    input  logic                                      tag_free_wr_valid_i,
    input  logic        [WrTagW-1:0]                  tag_free_wr_tag_i,
    // tx reads of the request table and write-data buffer (data on the next cycle)
    input  logic                                      desc_rd_valid_i,
    input  logic        [QidW-1:0]                    desc_rd_qid_i,
    output req_desc_t                                 desc_rd_o,
    input  logic        [SlotsPerBlock:0]             wdb_rd_valid_i,
    input  logic        [SlotsPerBlock:0][WrTagW-1:0] wdb_rd_wtag_i,
    output logic        [SlotsPerBlock:0][ SlotW-1:0] wdb_rd_data_o,
    // fault log
    output logic                                      fault_valid_o,
    output fault_t                                    fault_o
);
endmodule
