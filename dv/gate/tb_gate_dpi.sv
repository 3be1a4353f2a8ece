// Stand-ins for the DPI functions of the RTL's monitors and RAM models, which a netlist lacks.

// MONITOR IMPORTS
// The harness defines these, and nothing in a netlist calls them.
import "DPI-C" function void dmsc_monitor_dir_write(
  input string where,
  input int set,
  input int way,
  input longint unsigned la,
  input int state,
  input longint unsigned holders
);

import "DPI-C" function void dmsc_monitor_cover(
  input string where,
  input int tracker,
  input bit busy,
  input longint unsigned la,
  input longint unsigned hosts
);

// RAM EXPORTS
// Fault injection finds no RAM wrapper scope in a netlist, so it never calls these.
export "DPI-C" function dmsc_ram_sp_width;
export "DPI-C" function dmsc_ram_sp_read;
export "DPI-C" function dmsc_ram_sp_flip;

function int dmsc_ram_sp_width();
  return 0;
endfunction

function int unsigned dmsc_ram_sp_read(input int row, input int chunk);
  return 0;
endfunction

function void dmsc_ram_sp_flip(input int row, input int position);
endfunction
