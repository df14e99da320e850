rtl/gray/usk_gray_window.sv
rtl/gray/usk_gray_filter.sv
rtl/gray/usk_gray_extreme.sv
rtl/gray/usk_gray_stage.sv
