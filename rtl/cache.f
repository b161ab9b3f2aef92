rtl/cache/pgn_enc_cache_pkg.sv
rtl/cache/pgn_enc_cache_config.sv
rtl/cache/pgn_enc_cache_lookup.sv
rtl/cache/pgn_enc_cache_mshr.sv
rtl/cache/pgn_enc_cache_fill.sv
rtl/cache/pgn_enc_cache_seq.sv
rtl/cache/pgn_enc_cache_respond.sv
rtl/cache/pgn_enc_cache.sv
