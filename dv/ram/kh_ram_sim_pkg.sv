// RAM model helpers

package kh_ram_sim_pkg;

  // Seed from the plusarg and the instance name, so that every array starts with its own contents
  function automatic int unsigned instance_seed(string name);
    int unsigned seed;
    if (!$value$plusargs("ram_seed=%d", seed)) seed = $urandom;
    for (int index = 0; index < name.len(); index++) seed = (seed ^ 32'(name[index])) * 32'h0100_0193;
    return seed;
  endfunction

endpackage
