[tasks]
order_w4_n16 order
order_w4_n20 order
order_w4_n24 order
order_w4_n32 order
order_w1_n40 order
order_w1_n64 order
order_w1_n72 order
cover_w4_n24 cover
cover_w1_n64 cover
hold

[options]
order: mode bmc
cover: mode cover
hold: mode prove
order_w4_n16: depth 20
order_w4_n20: depth 24
order_w4_n24: depth 28
order_w4_n32: depth 36
order_w1_n40: depth 44
order_w1_n64: depth 68
order_w1_n72: depth 76
cover_w4_n24: depth 28
cover_w1_n64: depth 68
hold: depth 2
order_w4_n16: timeout 900
order_w4_n20: timeout 900
order_w4_n24: timeout 900
order_w4_n32: timeout 900
order_w1_n40: timeout 900
order_w1_n64: timeout 900
order_w1_n72: timeout 3600
cover_w4_n24: timeout 900
cover_w1_n64: timeout 900
hold: timeout 900

[engines]
order: abc bmc3
cover: smtbmc yices
hold: smtbmc yices

[script]
order_w4_n16: read_slang -DSYNTHESIS -G WINDOWS=4 -G N=16 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
order_w4_n20: read_slang -DSYNTHESIS -G WINDOWS=4 -G N=20 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
order_w4_n24: read_slang -DSYNTHESIS -G WINDOWS=4 -G N=24 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
order_w4_n32: read_slang -DSYNTHESIS -G WINDOWS=4 -G N=32 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
order_w1_n40: read_slang -DSYNTHESIS -G WINDOWS=1 -G N=40 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
order_w1_n64: read_slang -DSYNTHESIS -G WINDOWS=1 -G N=64 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
order_w1_n72: read_slang -DSYNTHESIS -G WINDOWS=1 -G N=72 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
cover_w4_n24: read_slang -DSYNTHESIS -G WINDOWS=4 -G N=24 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
cover_w1_n64: read_slang -DSYNTHESIS -G WINDOWS=1 -G N=64 --top fv_ilv_agen gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen.sv
order: prep -top fv_ilv_agen
cover: prep -top fv_ilv_agen
hold: read_slang -DSYNTHESIS --top fv_ilv_agen_hold gr_ctc_pkg.sv gr_bo_add.sv gr_ilv_agen.sv fv_ilv_agen_hold.sv
hold: prep -top fv_ilv_agen_hold

[files]
../../rtl/gr_ctc_pkg.sv
../../rtl/gr_bo_add.sv
../../rtl/gr_ilv_agen.sv
fv_ilv_agen.sv
fv_ilv_agen_hold.sv
