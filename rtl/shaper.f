rtl/hsk_token_bucket.sv
rtl/hsk_shaper.sv
