[tasks]
fifo_flops stream
fifo_pass_through stream
skid stream
arb
credit
barrier

[options]
mode prove

[engines]
abc pdr

[script]
fifo_flops: read_slang -f files.f --top fv_stream -G KIND=0 -G WIDTH=4 -G DEPTH=4 -G PASS_THROUGH=0 -G LATENCY=0
fifo_pass_through: read_slang -f files.f --top fv_stream -G KIND=0 -G WIDTH=4 -G DEPTH=3 -G PASS_THROUGH=1 -G LATENCY=0
skid: read_slang -f files.f --top fv_stream -G KIND=1 -G WIDTH=4 -G LATENCY=1
arb: read_slang -f files.f --top fv_rr_arb -G N=4
credit: read_slang -f files.f --top fv_credit -G CREDITS=5
barrier: read_slang pgn_pkg.sv pgn_cmd_barrier.sv fv_barrier.sv --top fv_barrier -G ENGINES=2 -G LAYERS=2 -G POSITION_W=4
stream: prep -top fv_stream
arb: prep -top fv_rr_arb
credit: prep -top fv_credit
barrier: prep -top fv_barrier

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
../../rtl/pkg/pgn_pkg.sv
../../rtl/cmd/pgn_cmd_barrier.sv
fv_barrier.sv
