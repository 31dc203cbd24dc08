// DPI hooks of the behavioural macros into the testbench's macro store
package wkl_tb_macro_pkg;

  import "DPI-C" function void wkl_macro_register(
    input int id,
    input int depth,
    input int width,
    input int single_port
  );
  import "DPI-C" function longint unsigned wkl_macro_read(
    input int id,
    input int address
  );
  import "DPI-C" function void wkl_macro_write(
    input int id,
    input int address,
    input longint unsigned data
  );

endpackage
