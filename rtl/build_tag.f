-f rtl/build_cluster.f
// map tag
rtl/pjt_tag_pkg.sv
rtl/pjt_map.sv
rtl/pjt_tag_schedule.sv
rtl/pjt_tag_weights.sv
rtl/pjt_tag_operands.sv
rtl/pjt_tag_mac_array.sv
rtl/pjt_tag_combine.sv
rtl/pjt_tag_requant.sv
rtl/pjt_tag.sv
