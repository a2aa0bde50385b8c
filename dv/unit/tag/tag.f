-f rtl/hl_top.f
-f rtl/macros.f
dv/checkers/hl_tag_chk.sv
dv/unit/tag/tb_tag.sv
