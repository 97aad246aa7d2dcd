rtl/hsk_ingress.sv
