package amb_model_pkg;
  import amb_pkg::*;

  typedef bit [MAX_IO_W-1:0] amb_word_t;

  typedef class amb_fault_array;

  `include "amb_fault.svh"
  `include "amb_fault_array.svh"
  `include "amb_ecc_model.svh"
  `include "amb_march_prog.svh"
  `include "amb_march_interp.svh"
  `include "amb_sched_model.svh"
  `include "amb_fault_lines.svh"
  `include "amb_fuse_image.svh"
  `include "amb_count_model.svh"
  `include "amb_online_model.svh"
  `include "amb_scrub_model.svh"
  `include "amb_model_repair.svh"
  `include "amb_model_check.svh"
  `include "amb_scrub_queue_model.svh"
  `include "amb_network_model.svh"

  // SRAM MODEL REGISTRY
  // Every macro model registers its array under its collar and spare flag at time zero.
  amb_fault_array sram_registry[int unsigned];

  function automatic int unsigned sram_key(int unsigned collar, bit spare);
    return collar * 2 + int'(spare);
  endfunction

  function automatic void sram_register(amb_fault_array array);
    sram_registry[sram_key(array.collar, array.spare)] = array;
  endfunction

  function automatic amb_fault_array sram_get(int unsigned collar, bit spare);
    int unsigned key = sram_key(collar, spare);
    if (!sram_registry.exists(key)) return null;
    return sram_registry[key];
  endfunction
endpackage
