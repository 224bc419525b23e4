// FACTORY
function automatic amb_test_base amb_scrub_race_test_create(string name);
  case (name)
    default: return null;
  endcase
endfunction
