[gold]
read_slang -DSYNTHESIS -I {gold}/include -f {gold}/lgs_parse.list --top lgs_parse_step

[gate]
read_slang -DSYNTHESIS -I {gate}/include -f {gate}/lgs_parse.list --top lgs_parse_step

[script]
prep -top lgs_parse_step
memory_map -rom-only
# every internal signal becomes an output, so the two designs are compared on their whole
# state at every step and the induction needs no invariant of its own
expose

[partition *]
merge *

[strategy sat]
use sat
depth 1
