[tasks]
epoch
share
flight
cover
cover_full

[options]
epoch: mode prove
share: mode prove
share: depth 4
flight: mode bmc
flight: depth 142
cover: mode cover
cover: depth 24
cover_full: mode cover
cover_full: depth 24

[engines]
epoch: abc pdr
share: smtbmc bitwuzla
flight: abc bmc3
cover: smtbmc yices
cover_full: smtbmc yices

[script]
epoch: read_slang -DSYNTHESIS -G NUM_STAGES=8 -G CTX_MODEL=0 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_dispatch.sv lgs_parse_dispatch_sva.sv lgs_formal_start.sv lgs_parse_dispatch_prop.sv --top lgs_parse_dispatch_prop
share: read_slang -DSYNTHESIS -G NUM_STAGES=8 -G CTX_MODEL=1 -G LIVE_CTX=16 -G COMMITS=0 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_dispatch.sv lgs_parse_dispatch_sva.sv lgs_formal_start.sv lgs_parse_dispatch_prop.sv --top lgs_parse_dispatch_prop
flight: read_slang -DSYNTHESIS -G NUM_STAGES=12 -G CTX_MODEL=0 -G TRAFFIC=1 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_dispatch.sv lgs_parse_dispatch_sva.sv lgs_formal_start.sv lgs_parse_dispatch_prop.sv --top lgs_parse_dispatch_prop
cover: read_slang -DSYNTHESIS -G NUM_STAGES=8 -G CTX_MODEL=1 -G LIVE_CTX=16 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_dispatch.sv lgs_parse_dispatch_sva.sv lgs_formal_start.sv lgs_parse_dispatch_prop.sv --top lgs_parse_dispatch_prop
cover_full: read_slang -DSYNTHESIS -G NUM_STAGES=8 -G CTX_MODEL=1 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_dispatch.sv lgs_parse_dispatch_sva.sv lgs_formal_start.sv lgs_parse_dispatch_prop.sv --top lgs_parse_dispatch_prop
prep -top lgs_parse_dispatch_prop
epoch: chformal -assert -remove lgs_parse_dispatch_prop/u_sva.DispatchFlight_A lgs_parse_dispatch_prop/u_sva.DispatchShare_A lgs_parse_dispatch_prop/u_sva.DispatchCtxFree_A
share: chformal -assert -remove lgs_parse_dispatch_prop/u_sva.DispatchFlight_A lgs_parse_dispatch_prop/u_sva.DispatchBank_A
flight: chformal -assert -remove lgs_parse_dispatch_prop/u_sva.DispatchShare_A lgs_parse_dispatch_prop/u_sva.DispatchCtxFree_A lgs_parse_dispatch_prop/u_sva.DispatchBank_A

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_parse_dispatch_sva.sv
lgs_parse_dispatch_prop.sv
