rtl/hsk_csr.sv
