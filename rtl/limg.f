rtl/limg/usk_limg_pkg.sv
rtl/limg/usk_limg_runq.sv
rtl/limg/usk_limg_writer.sv
rtl/limg/usk_limg_banks.sv
rtl/limg/usk_limg_pass.sv
rtl/limg/usk_limg_port.sv
rtl/limg/usk_label_image.sv
