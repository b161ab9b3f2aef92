rtl/cache/pgn_enc_cache_checker.sv
