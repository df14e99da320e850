rtl/ingress/usk_ingress_pkg.sv
rtl/ingress/usk_ingress_port.sv
rtl/ingress/usk_ingress_frame.sv
rtl/ingress/usk_ingress_inject.sv
rtl/ingress/usk_ingress_errq.sv
rtl/ingress/usk_ingress.sv
rtl/ctx/usk_context.sv
