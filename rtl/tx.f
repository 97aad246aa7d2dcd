rtl/hsk_tx.sv
