rtl/hsk_csr_pkg.sv
rtl/hsk_csr_decode.sv
rtl/hsk_csr_staging.sv
rtl/hsk_csr_fault_log.sv
rtl/hsk_csr_counters.sv
rtl/hsk_csr.sv
