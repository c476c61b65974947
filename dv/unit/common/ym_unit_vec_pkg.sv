// Unit testbench vector readers

package ym_unit_vec_pkg;

  // Open a vector file, the run stops without it
  function automatic int open_vectors(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    return fd;
  endfunction

  // Read the kind of the next record, 0 at the end of the file
  function automatic bit next_record(input int fd, output string kind);
    return $fscanf(fd, "%s", kind) == 1;
  endfunction

  // Stop on a record with fields missing
  function automatic void check_fields(input int got, input int want, input string what);
    if (got != want) $fatal(1, "bad %s line", what);
  endfunction

  // Stop on a continuation line of another kind, or with fields missing
  function automatic void check_line(input int got, input int want, input string kind,
                                     input string expect_kind, input string what);
    if (got != want || kind != expect_kind) $fatal(1, "bad %s line", what);
  endfunction

  function automatic void unknown_record(input string kind);
    $fatal(1, "unknown vector line %s", kind);
  endfunction

  // Spread one 64-byte beat over a byte image
  function automatic void put_beat(ref byte unsigned bytes[], input int beat, input logic [511:0] line);
    for (int k = 0; k < 64; k++) bytes[beat*64+k] = line[8*k+:8];
  endfunction

endpackage
