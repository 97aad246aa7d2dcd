rtl/hsk_rx_pkg.sv
rtl/hsk_rx_stream.sv
rtl/hsk_rx_session.sv
rtl/hsk_rx_freelist.sv
rtl/hsk_rx_parse.sv
rtl/hsk_rx_items.sv
rtl/hsk_rx_rsp_queue.sv
rtl/hsk_rx_reserve.sv
rtl/hsk_rx_line_return.sv
rtl/hsk_rx_rsp_feed.sv
rtl/hsk_rx_frame.sv
rtl/hsk_rx_req.sv
rtl/hsk_rx_elem.sv
rtl/hsk_rx_rspdata.sv
rtl/hsk_rx_land.sv
rtl/hsk_rx.sv
