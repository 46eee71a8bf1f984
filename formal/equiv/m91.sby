# ==============================================================================
# m91.sby : vertex unit with the vertex register reset to all ones
# ==============================================================================
[tasks]
small
default
large

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -G NUM_TRACK=1 --top pjt_pf_vertex_equiv pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_vertex.sv mutant/pjt_pf_vertex.sv pjt_pf_vertex_equiv.sv
default: read_slang -D FORMAL -G NUM_TRACK=2 --top pjt_pf_vertex_equiv pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_vertex.sv mutant/pjt_pf_vertex.sv pjt_pf_vertex_equiv.sv
large: read_slang -D FORMAL -G NUM_TRACK=4 --top pjt_pf_vertex_equiv pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_vertex.sv mutant/pjt_pf_vertex.sv pjt_pf_vertex_equiv.sv
prep -top pjt_pf_vertex_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_pf_pkg.sv
../../rtl/pjt_pf_vertex.sv
mutant/pjt_pf_vertex.sv ../../build/equiv/m91/pjt_pf_vertex.sv
pjt_pf_vertex_equiv.sv
