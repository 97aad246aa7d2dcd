# One token bucket: level bounds, grant check and the window bound
[tasks]
full
small
window
cover

[options]
full: mode prove
full: depth 6
small: mode prove
window: mode bmc
window: depth 24
cover: mode cover
cover: depth 24

[engines]
full: smtbmc yices
small: abc pdr
window: smtbmc yices
cover: smtbmc yices

[script]
full: read_slang -D FORMAL --top hsk_token_bucket_formal hsk_token_bucket.sv hsk_token_bucket_props.sv hsk_token_bucket_bind.sv hsk_token_bucket_formal.sv
small: read_slang -D FORMAL --top hsk_token_bucket_formal -G CostW=3 -G FracW=2 -G RateW=4 -G BurstW=4 hsk_token_bucket.sv hsk_token_bucket_props.sv hsk_token_bucket_bind.sv hsk_token_bucket_formal.sv
window: read_slang -D FORMAL -D HSK_FORMAL_WINDOW --top hsk_token_bucket_formal -G CostW=2 -G FracW=1 -G RateW=2 -G BurstW=2 hsk_token_bucket.sv hsk_token_bucket_props.sv hsk_token_bucket_bind.sv hsk_token_bucket_formal.sv
cover: read_slang -D FORMAL -D HSK_FORMAL_WINDOW --top hsk_token_bucket_formal -G CostW=3 -G FracW=2 -G RateW=4 -G BurstW=4 hsk_token_bucket.sv hsk_token_bucket_props.sv hsk_token_bucket_bind.sv hsk_token_bucket_formal.sv
prep -top hsk_token_bucket_formal

[files]
rtl/hsk_token_bucket.sv
formal/hsk_token_bucket_props.sv
formal/hsk_token_bucket_bind.sv
formal/hsk_token_bucket_formal.sv
