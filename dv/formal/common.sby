[tasks]
fifo_flops stream
fifo_pass_through stream
skid stream
arb
credit
fifo_ram stream other_engine
fbuf_queue

[options]
mode prove
fifo_ram: depth 12

[engines]
~other_engine: abc pdr
fifo_ram: smtbmc

[script]
fifo_flops: read_slang -f files.f --top fv_stream -G KIND=0 -G WIDTH=4 -G DEPTH=4 -G PASS_THROUGH=0 -G LATENCY=0
fifo_pass_through: read_slang -f files.f --top fv_stream -G KIND=0 -G WIDTH=4 -G DEPTH=3 -G PASS_THROUGH=1 -G LATENCY=0
skid: read_slang -f files.f --top fv_stream -G KIND=1 -G WIDTH=4 -G LATENCY=1
arb: read_slang -f files.f --top fv_rr_arb -G N=4
credit: read_slang -f files.f --top fv_credit -G CREDITS=5
fifo_ram: read_slang -f files.f --top fv_stream -G KIND=0 -G WIDTH=1 -G DEPTH=33 -G PASS_THROUGH=0 -G LATENCY=3
stream: prep -top fv_stream
arb: prep -top fv_rr_arb
credit: prep -top fv_credit
fbuf_queue: read_slang -f files.f --top fv_fbuf_queue -G WIDTH=4
fbuf_queue: prep -top fv_fbuf_queue

[files]
files.f
../../rtl/common/pgn_ram_1r1w_macro.sv
../../rtl/common/pgn_ram_1r1w.sv
../../rtl/common/pgn_fifo_flops.sv
../../rtl/common/pgn_fifo.sv
../../rtl/common/pgn_skid.sv
../../rtl/common/pgn_rr_arb.sv
../../rtl/common/pgn_credit.sv
fv_stream.sv
fv_rr_arb.sv
fv_credit.sv
fv_storage.sv
../../rtl/engine/seq/pgn_feature_buf_queue.sv
fv_fbuf_queue.sv
