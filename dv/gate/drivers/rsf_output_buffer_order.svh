  // The phase runs freely and the tag changes only at the start of phase 0, where the parent
  // loads it, so it is held from the context read to the check.
  task automatic drive_protocol;
    phase_i = phase_i + 2'd1;
    if (phase_i == 2'd0) tag_i = $bits(tag_i)'({$urandom, $urandom});
  endtask
