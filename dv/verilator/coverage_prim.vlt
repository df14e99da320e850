`verilator_config
// =============================================================================
// coverage_prim.vlt : RAM and SECDED primitives, measured in their own tests
// =============================================================================

// The simulator unrolls the loops of these files and puts a counter into every
// unrolled copy, which made over 70% of the generated code of the labeling
// core. Builds other than the primitive unit tests therefore leave them out.
coverage_off -file "rtl/prim/usk_ram_banked.sv"
coverage_off -file "rtl/prim/usk_ram_sp.sv"
coverage_off -file "rtl/prim/usk_secded_dec.sv"
coverage_off -file "rtl/prim/usk_secded_enc.sv"
