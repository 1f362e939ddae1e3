// =============================================================================
// ew_tb_alloc.svh
// Address allocator for test buffers
// =============================================================================

class ew_tb_alloc;

  longint unsigned next;

  function new(longint unsigned first);
    next = first;
  endfunction

  // Small buffers start a random number of alignment steps apart
  function longint unsigned get(longint unsigned bytes, longint unsigned align);
    longint unsigned addr;
    if (align < 4096) next += align * stim_range(7);
    addr = round_up(next, align);
    next = addr + bytes;
    return addr;
  endfunction

endclass
