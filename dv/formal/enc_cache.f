pgn_pkg_proof.sv
pgn_enc_cache_pkg_proof.sv
pgn_rr_arb.sv
pgn_enc_cache_lookup.sv
pgn_enc_cache_mshr.sv
fv_enc_cache.sv
