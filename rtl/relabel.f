rtl/relabel/usk_relabel_pkg.sv
rtl/relabel/usk_relabel_queue.sv
rtl/relabel/usk_relabel_read.sv
rtl/relabel/usk_relabel_map.sv
rtl/relabel/usk_relabel_write.sv
rtl/relabel/usk_relabel.sv
