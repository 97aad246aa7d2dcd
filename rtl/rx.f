rtl/hsk_rx.sv
