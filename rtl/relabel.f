rtl/relabel/usk_relabel.sv
