-f rtl/checkers.f
// map tag
rtl/checkers/pjt_map_checker.sv
rtl/checkers/pjt_tag_checker.sv
