rtl/morph/usk_row_window.sv
rtl/morph/usk_morph_stage.sv
rtl/morph/usk_morph.sv
