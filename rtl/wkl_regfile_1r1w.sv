// One-read one-write register file
//
// Read data is registered. It is valid the cycle after read_enable and holds
// its value while read_enable is low. When a write and a read meet on the
// same address in one cycle, the read returns the old contents. Arrays of up
// to 4,096 bits are built from flops. Larger ones map to fakeregfile_128x64
// on ASAP7, which is the only large shape the platform offers us.
module wkl_regfile_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] write_addr,
    input  logic [       WIDTH-1:0] write_data,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_addr,
    output logic [       WIDTH-1:0] read_data
);

  localparam bit MacroShape = (DEPTH == 128) && (WIDTH == 64);

`ifdef WKL_ASAP7
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = (DEPTH * WIDTH) > FlopLimitBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro && !MacroShape) begin : g_shape_check
    $fatal(1, "wkl_regfile_1r1w: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end

  if (UseMacro) begin : g_macro

    fakeregfile_128x64 macro (
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_addr),
        .rdata_out(read_data),
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_addr),
        .wdata_in (write_data),
        .wmask_in ({WIDTH{1'b1}})
    );

  end else begin : g_array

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

  end

endmodule
