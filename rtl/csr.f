rtl/hsk_csr_fault_log.sv
rtl/hsk_csr_counters.sv
rtl/hsk_csr.sv
