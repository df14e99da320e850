rtl/hist/usk_histogram.sv
