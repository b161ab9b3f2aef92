rtl/cache/pgn_enc_cache_checker.sv
rtl/cache/pgn_enc_cache_proof_checker.sv
