// Counters shared by the simulation checkers of the formal properties.
package formal_sva_pkg;

  int unsigned failures = 0;  // failed assertions
  int unsigned tracked = 0;  // tracked flits and words seen leaving

  function automatic void fail(string property_name, string scope);
    failures++;
    $error("%s failed in %s", property_name, scope);
  endfunction

  function automatic void note_tracked();
    tracked++;
  endfunction

endpackage
