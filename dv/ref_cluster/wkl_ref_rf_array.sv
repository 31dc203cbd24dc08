// Simulation model of a 1R1W register-file macro with registered read data

module wkl_ref_rf_array #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 16,
    localparam int unsigned AddressWidth = $clog2(DEPTH)
) (
    input  logic                    clk,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] write_addr,
    input  logic [       WIDTH-1:0] write_data,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_addr,
    output logic [       WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory_q[write_addr] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data_q <= memory_q[read_addr];
    end
  end

  assign read_data = read_data_q;

endmodule
