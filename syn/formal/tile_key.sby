[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_tile_loader -G KEY_W=4 -G PAIR_W=2 -G PART_W=1 -G INDEX_W=2 -G WORD_BASE=1 -G SUMS=1 -I include --map-keyword-version 1364-2005+*.v rzf_tile_loader.v rzf_formal_tile_loader.sv rzf_formal_tile_loader_bind.sv
prep -top rzf_tile_loader

[files]
rtl/include/
rtl/prim/rzf_tile_loader.v
syn/formal/rzf_formal_tile_loader.sv
syn/formal/rzf_formal_tile_loader_bind.sv
