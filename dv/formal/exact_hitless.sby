[tasks]
write_256 write
write_1024 write
search_256 search
search_1024 search
cover_write
cover_search

[options]
write: mode bmc
search: mode bmc
cover_write: mode cover
cover_search: mode cover
depth 5

[engines]
smtbmc bitwuzla

[script]
write_256: read_slang -DSYNTHESIS -G DEPTH=256 -G START_WRITE=1 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/common/lgs_crc32.sv rtl/stage/lgs_stage_pkg.sv rtl/stage/lgs_exact_pkg.sv rtl/stage/lgs_exact_seed.sv rtl/stage/lgs_exact_stash.sv rtl/stage/lgs_exact_lookup.sv rtl/stage/lgs_exact_path.sv rtl/stage/lgs_exact_read.sv rtl/stage/lgs_exact_drain.sv rtl/stage/lgs_exact_write.sv rtl/stage/lgs_exact_engine.sv rtl/stage/lgs_exact_fix.sv rtl/stage/lgs_exact.sv abstract/lgs_secded_enc.sv abstract/lgs_secded_dec.sv abstract/lgs_ram_dp.sv abstract/lgs_exact_hash.sv lgs_exact_hitless_prop.sv --top lgs_exact_hitless_prop
write_1024: read_slang -DSYNTHESIS -G DEPTH=1024 -G START_WRITE=1 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/common/lgs_crc32.sv rtl/stage/lgs_stage_pkg.sv rtl/stage/lgs_exact_pkg.sv rtl/stage/lgs_exact_seed.sv rtl/stage/lgs_exact_stash.sv rtl/stage/lgs_exact_lookup.sv rtl/stage/lgs_exact_path.sv rtl/stage/lgs_exact_read.sv rtl/stage/lgs_exact_drain.sv rtl/stage/lgs_exact_write.sv rtl/stage/lgs_exact_engine.sv rtl/stage/lgs_exact_fix.sv rtl/stage/lgs_exact.sv abstract/lgs_secded_enc.sv abstract/lgs_secded_dec.sv abstract/lgs_ram_dp.sv abstract/lgs_exact_hash.sv lgs_exact_hitless_prop.sv --top lgs_exact_hitless_prop
cover_write: read_slang -DSYNTHESIS -G DEPTH=256 -G START_WRITE=1 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/common/lgs_crc32.sv rtl/stage/lgs_stage_pkg.sv rtl/stage/lgs_exact_pkg.sv rtl/stage/lgs_exact_seed.sv rtl/stage/lgs_exact_stash.sv rtl/stage/lgs_exact_lookup.sv rtl/stage/lgs_exact_path.sv rtl/stage/lgs_exact_read.sv rtl/stage/lgs_exact_drain.sv rtl/stage/lgs_exact_write.sv rtl/stage/lgs_exact_engine.sv rtl/stage/lgs_exact_fix.sv rtl/stage/lgs_exact.sv abstract/lgs_secded_enc.sv abstract/lgs_secded_dec.sv abstract/lgs_ram_dp.sv abstract/lgs_exact_hash.sv lgs_exact_hitless_prop.sv --top lgs_exact_hitless_prop
search_256: read_slang -DSYNTHESIS -G DEPTH=256 -G START_WRITE=0 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/common/lgs_crc32.sv rtl/stage/lgs_stage_pkg.sv rtl/stage/lgs_exact_pkg.sv rtl/stage/lgs_exact_seed.sv rtl/stage/lgs_exact_stash.sv rtl/stage/lgs_exact_lookup.sv rtl/stage/lgs_exact_path.sv rtl/stage/lgs_exact_read.sv rtl/stage/lgs_exact_drain.sv rtl/stage/lgs_exact_write.sv rtl/stage/lgs_exact_engine.sv rtl/stage/lgs_exact_fix.sv rtl/stage/lgs_exact.sv abstract/lgs_secded_enc.sv abstract/lgs_secded_dec.sv abstract/lgs_ram_dp.sv abstract/lgs_exact_hash.sv lgs_exact_hitless_prop.sv --top lgs_exact_hitless_prop
search_1024: read_slang -DSYNTHESIS -G DEPTH=1024 -G START_WRITE=0 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/common/lgs_crc32.sv rtl/stage/lgs_stage_pkg.sv rtl/stage/lgs_exact_pkg.sv rtl/stage/lgs_exact_seed.sv rtl/stage/lgs_exact_stash.sv rtl/stage/lgs_exact_lookup.sv rtl/stage/lgs_exact_path.sv rtl/stage/lgs_exact_read.sv rtl/stage/lgs_exact_drain.sv rtl/stage/lgs_exact_write.sv rtl/stage/lgs_exact_engine.sv rtl/stage/lgs_exact_fix.sv rtl/stage/lgs_exact.sv abstract/lgs_secded_enc.sv abstract/lgs_secded_dec.sv abstract/lgs_ram_dp.sv abstract/lgs_exact_hash.sv lgs_exact_hitless_prop.sv --top lgs_exact_hitless_prop
cover_search: read_slang -DSYNTHESIS -G DEPTH=256 -G START_WRITE=0 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/common/lgs_crc32.sv rtl/stage/lgs_stage_pkg.sv rtl/stage/lgs_exact_pkg.sv rtl/stage/lgs_exact_seed.sv rtl/stage/lgs_exact_stash.sv rtl/stage/lgs_exact_lookup.sv rtl/stage/lgs_exact_path.sv rtl/stage/lgs_exact_read.sv rtl/stage/lgs_exact_drain.sv rtl/stage/lgs_exact_write.sv rtl/stage/lgs_exact_engine.sv rtl/stage/lgs_exact_fix.sv rtl/stage/lgs_exact.sv abstract/lgs_secded_enc.sv abstract/lgs_secded_dec.sv abstract/lgs_ram_dp.sv abstract/lgs_exact_hash.sv lgs_exact_hitless_prop.sv --top lgs_exact_hitless_prop
# the free words of the abstract ram and hash are undriven
setundef -undriven -anyseq
prep -top lgs_exact_hitless_prop
# the pipeline arrays of the lookup as registers
memory_map

[files]
rtl ../../rtl
abstract abstract
lgs_exact_hitless_prop.sv
