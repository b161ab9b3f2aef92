[tasks]
fifo_flops stream
fifo_pass_through stream
skid stream
arb
credit
fifo_ram stream other_engine
fbuf_queue
fbuf other_engine
mem_read other_engine
mem_write
mem_write_done other_engine
writeback other_engine
cmd_record other_engine
cmd_dispatch other_engine
enc_cache other_engine
enc_cache_answer other_engine
watchdog_bounds other_engine
watchdog_count other_engine
barrier

[options]
mode prove
fifo_ram: depth 12
fbuf: depth 8
mem_read: depth 2
mem_write_done: depth 10
cmd_record: depth 6
cmd_dispatch: depth 8
watchdog_bounds: depth 8
watchdog_count: depth 12
writeback: depth 6
enc_cache: depth 5
enc_cache_answer: depth 16

[engines]
~other_engine: abc pdr
fifo_ram: smtbmc
watchdog_bounds: smtbmc
watchdog_count: smtbmc
writeback: smtbmc
enc_cache: smtbmc
enc_cache_answer: smtbmc
cmd_record: smtbmc
cmd_dispatch: smtbmc
mem_write_done: smtbmc
mem_read: smtbmc bitwuzla
fbuf: smtbmc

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
fbuf: read_slang -f files.f -f fbuf.f --top fv_feature_buf -G PORTS=2 -G WORDS=4 -G BANKS=2
fbuf: prep -top fv_feature_buf
mem_read: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv MAX_READS=4 AXI_ID_W=2 MAX_BURST_BEATS=2 RD_CLIENTS=3 WR_CLIENTS=2 WBUF_READ_LIMIT=1 MEM_TAG_W=3 AXI_ADDR_W=16
mem_read: read_slang -f mem.f --top fv_mem_read -G MAX_BEATS=4
mem_read: prep -top fv_mem_read
watchdog_bounds: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv MAX_NODES=2 MAX_EDGES=2 MAX_PASSES=1 MAX_LAYERS=2
watchdog_bounds: read_slang pgn_pkg_proof.sv pgn_watchdog.sv fv_storage.sv fv_watchdog.sv --top fv_watchdog -G PART=0 -G CONTEXTS=2 -G MAX_MEM_TERM=15
watchdog_bounds: prep -top fv_watchdog
watchdog_count: read_slang pgn_pkg.sv pgn_watchdog.sv fv_storage.sv fv_watchdog.sv --top fv_watchdog -G PART=1 -G CONTEXTS=2
watchdog_count: cutpoint fv_watchdog/u_dut.memory_bound fv_watchdog/u_dut.compute_bound
watchdog_count: prep -top fv_watchdog
barrier: read_slang pgn_pkg.sv pgn_cmd_barrier.sv fv_barrier.sv --top fv_barrier -G ENGINES=2 -G LAYERS=2 -G POSITION_W=4
barrier: prep -top fv_barrier
mem_write: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv AXI_ID_W=1 MAX_BURST_BEATS=2 WR_CLIENTS=2 MEM_TAG_W=3 MEM_MAX_REQ_BEATS=4 AXI_ADDR_W=16
mem_write: read_slang -f mem_write.f --top fv_mem_write -G PART=0 -G MAX_BEATS=4
mem_write: prep -top fv_mem_write
mem_write_done: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv AXI_ID_W=1 MAX_BURST_BEATS=2 WR_CLIENTS=2 MEM_TAG_W=3 MEM_MAX_REQ_BEATS=4 AXI_ADDR_W=16
mem_write_done: read_slang -f mem_write.f --top fv_mem_write -G PART=1 -G MAX_BEATS=4
mem_write_done: prep -top fv_mem_write
writeback: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv AXI_ADDR_W=16 MAX_NODES=8 MEM_MAX_REQ_BEATS=4
writeback: read_slang -f writeback.f --top fv_writeback
writeback: prep -top fv_writeback
cmd_record: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv MEM_TAG_W=2
cmd_record: ! python3 resize_pkg.py pgn_cmd_pkg.sv pgn_cmd_pkg_proof.sv JOB_CONTEXTS=2 WRITE_TAGS=2
cmd_record: read_slang -f cmd_record.f --top fv_cmd_record -G ENGINES=2 -G MAX_GRAPHS=3
cmd_record: prep -top fv_cmd_record
cmd_dispatch: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv MEM_TAG_W=2 WINDOW_DEPTH=4 MAX_NODES=4 MAX_EDGES=4 MAX_SLOTS=4
cmd_dispatch: ! python3 resize_pkg.py pgn_cmd_pkg.sv pgn_cmd_pkg_proof.sv JOB_CONTEXTS=2 WRITE_TAGS=2
cmd_dispatch: read_slang -f cmd_dispatch.f --top fv_cmd_dispatch -G ENGINES=2 -G GRAPH_W=3
cmd_dispatch: prep -top fv_cmd_dispatch
enc_cache: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv NUM_ENGINES=2 CACHE_MSHRS=2 CACHE_SETS=2 CACHE_WAYS=2 CODE_W=2 EPOCH_W=2 CACHE_TAG_W=1 WAVE_W=1
enc_cache: ! python3 resize_pkg.py pgn_enc_cache_pkg.sv pgn_enc_cache_pkg_proof.sv HIT_QUEUE_DEPTH=2 REFUSE_DEPTH=2
enc_cache: read_slang -f enc_cache.f --top fv_enc_cache
enc_cache: prep -top fv_enc_cache
enc_cache_answer: ! python3 resize_pkg.py pgn_pkg.sv pgn_pkg_proof.sv NUM_ENGINES=2 CACHE_MSHRS=2 CACHE_SETS=2 CACHE_WAYS=2 CODE_W=2 EPOCH_W=2 CACHE_TAG_W=1 WAVE_W=1
enc_cache_answer: ! python3 resize_pkg.py pgn_enc_cache_pkg.sv pgn_enc_cache_pkg_proof.sv HIT_QUEUE_DEPTH=2 REFUSE_DEPTH=2
enc_cache_answer: read_slang -f enc_cache.f --top fv_enc_cache -G ANSWER=1
enc_cache_answer: prep -top fv_enc_cache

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
fbuf.f
../../rtl/pkg/pgn_pkg.sv
../../rtl/if/pgn_fbuf_if.sv
../../rtl/common/pgn_ram_sp_macro.sv
../../rtl/common/pgn_ram_sp.sv
../../rtl/engine/seq/pgn_feature_buf.sv
fv_feature_buf.sv
resize_pkg.py
mem.f
../../rtl/mem/pgn_mem_burst_size.sv
../../rtl/mem/pgn_mem_id_pool.sv
../../rtl/mem/pgn_mem_read.sv
fv_mem_read.sv
../../rtl/engine/seq/pgn_watchdog.sv
fv_watchdog.sv
../../rtl/cmd/pgn_cmd_barrier.sv
fv_barrier.sv
mem_write.f
../../rtl/mem/pgn_mem_write.sv
fv_mem_write.sv
writeback.f
../../rtl/if/pgn_mem_wr_if.sv
../../rtl/engine/seq/pgn_writeback.sv
fv_writeback.sv
cmd_record.f
../../rtl/cmd/pgn_cmd_pkg.sv
../../rtl/cmd/pgn_cmd_errlog.sv
../../rtl/cmd/pgn_cmd_record.sv
fv_cmd_record.sv
cmd_dispatch.f
../../rtl/cmd/pgn_cmd_pair.sv
../../rtl/cmd/pgn_cmd_window.sv
fv_cmd_dispatch.sv
enc_cache.f
../../rtl/cache/pgn_enc_cache_pkg.sv
../../rtl/cache/pgn_enc_cache_lookup.sv
../../rtl/cache/pgn_enc_cache_mshr.sv
fv_enc_cache.sv
