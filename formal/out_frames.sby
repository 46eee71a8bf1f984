# ==============================================================================
# out_frames.sby : one frame per crossing at its latency, both builds
# ==============================================================================
[tasks]
cluster_bmc cluster bmc
tag_bmc tag bmc
cluster_cover cluster cover
tag_cover tag cover

[options]
bmc: mode bmc
cluster_bmc: depth 96
tag_bmc: depth 64
cover: mode cover
cluster_cover: depth 26
tag_cover: depth 50

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
cluster: read_slang -D FORMAL --top pjt_out_formal -G TAG_BUILD=0 pjt_pkg.sv pjt_out.sv pjt_out_formal.sv
tag: read_slang -D FORMAL --top pjt_out_formal -G TAG_BUILD=1 pjt_pkg.sv pjt_out.sv pjt_out_formal.sv
prep -top pjt_out_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_out.sv
pjt_out_formal.sv
