# ==============================================================================
# m26.sby : idle side jet of the schedule, never read by the tagger
# ==============================================================================
[tasks]
schedule
unread

[options]
mode prove
depth 20

[engines]
abc pdr

[script]
schedule: read_slang -D FORMAL pjt_pkg.sv pjt_tag_pkg.sv pjt_tag_schedule.sv mutant/pjt_tag_schedule.sv pjt_tag_schedule_equiv.sv
schedule: prep -top pjt_tag_schedule_equiv
unread: read_slang -D FORMAL pjt_pkg.sv pjt_tag_pkg.sv mutant/pjt_tag_schedule.sv mutant/pjt_tag_weights.sv mutant/pjt_tag_operands.sv mutant/pjt_tag_mac_array.sv mutant/pjt_tag_combine.sv mutant/pjt_tag_requant.sv mutant/pjt_tag.sv
unread: hierarchy -top pjt_tag_mutant
unread: proc
unread: flatten
# The changed nets are driven before the unused logic is removed, and not after
unread: select -assert-min 1 w:u_schedule.side_jet w:u_schedule.side_present %u %ci1 c:* %i
unread: opt_clean
unread: select -assert-count 2 w:u_schedule.side_jet w:u_schedule.side_present %u
unread: select -assert-none w:u_schedule.side_jet w:u_schedule.side_present %u %ci1 c:* %i
unread: prep -top pjt_tag_mutant

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_tag_pkg.sv
../../rtl/pjt_tag_schedule.sv
../../rtl/pjt_tag_weights.sv
../../rtl/pjt_tag_operands.sv
../../rtl/pjt_tag_mac_array.sv
../../rtl/pjt_tag_combine.sv
../../rtl/pjt_tag_requant.sv
../../rtl/pjt_tag.sv
mutant/pjt_tag_schedule.sv ../../build/equiv/m26/pjt_tag_schedule.sv
mutant/pjt_tag_weights.sv ../../build/equiv/m26/pjt_tag_weights.sv
mutant/pjt_tag_operands.sv ../../build/equiv/m26/pjt_tag_operands.sv
mutant/pjt_tag_mac_array.sv ../../build/equiv/m26/pjt_tag_mac_array.sv
mutant/pjt_tag_combine.sv ../../build/equiv/m26/pjt_tag_combine.sv
mutant/pjt_tag_requant.sv ../../build/equiv/m26/pjt_tag_requant.sv
mutant/pjt_tag.sv ../../build/equiv/m26/pjt_tag.sv
pjt_tag_schedule_equiv.sv
