[tasks]
control
induct
result
cover

[options]
control: mode prove
induct: mode prove
induct: depth 6
result: mode prove
result: depth 4
cover: mode cover
cover: depth 24

[engines]
control: abc pdr
induct: smtbmc yices
result: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
control: read_slang -DSYNTHESIS -G STRENGTHEN=0 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_finish_offer.sv rtl/parse/lgs_parse_finish_slice.sv rtl/parse/lgs_parse_finish.sv lgs_parse_finish_sva.sv lgs_formal_start.sv lgs_parse_finish_prop.sv --top lgs_parse_finish_prop
induct: read_slang -DSYNTHESIS -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_finish_offer.sv rtl/parse/lgs_parse_finish_slice.sv rtl/parse/lgs_parse_finish.sv lgs_parse_finish_sva.sv lgs_formal_start.sv lgs_parse_finish_prop.sv --top lgs_parse_finish_prop
result: read_slang -DSYNTHESIS -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_finish_offer.sv rtl/parse/lgs_parse_finish_slice.sv rtl/parse/lgs_parse_finish.sv lgs_parse_finish_sva.sv lgs_formal_start.sv lgs_parse_finish_prop.sv --top lgs_parse_finish_prop
cover: read_slang -DSYNTHESIS -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_finish_offer.sv rtl/parse/lgs_parse_finish_slice.sv rtl/parse/lgs_parse_finish.sv lgs_parse_finish_sva.sv lgs_formal_start.sv lgs_parse_finish_prop.sv --top lgs_parse_finish_prop
prep -top lgs_parse_finish_prop
# the hold, capture, prompt and fair offer rules by pdr, which the inductions assume
control: chformal -assert -remove lgs_parse_finish_prop/u_sva.FinishFreeLate_A lgs_parse_finish_prop/u_sva.FinishOfferDone_A lgs_parse_finish_prop/u_sva.FinishOfferOnce_A lgs_parse_finish_prop/u_sva.FinishResult_A
induct: chformal -assert -remove lgs_parse_finish_prop/u_sva.FinishResult_A
induct: chformal -assert2assume lgs_parse_finish_prop/u_sva.FinishFreeCaptured_A lgs_parse_finish_prop/u_sva.FinishOfferHold_A lgs_parse_finish_prop/u_sva.FinishOfferPrompt_A lgs_parse_finish_prop/u_sva.FinishOfferFair_A
result: chformal -assert2assume lgs_parse_finish_prop/u_sva.FinishOffer* lgs_parse_finish_prop/u_sva.FinishFree*

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_parse_finish_sva.sv
lgs_parse_finish_prop.sv
