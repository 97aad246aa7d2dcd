rtl/hsk_ingress_burst.sv
rtl/hsk_ingress_tag_pool.sv
rtl/hsk_ingress_windows.sv
rtl/hsk_ingress_req_table.sv
rtl/hsk_ingress_wdata.sv
rtl/hsk_ingress_acl.sv
rtl/hsk_ingress_caps.sv
rtl/hsk_ingress.sv
