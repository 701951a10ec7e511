package fth_model_pkg;
  import fth_pkg::*;
  import fth_tables_pkg::*;

  typedef bit fth_bits_t[];

  `include "fth_model_code.svh"
  `include "fth_model_enc.svh"
  `include "fth_model_pbch.svh"

endpackage
