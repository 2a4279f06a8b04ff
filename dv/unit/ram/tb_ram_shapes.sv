// Every tested shape in one build, and +shape=DEPTHxWIDTH picks the one that runs
module tb_ram_shapes;

  localparam int unsigned SHAPES = 8;
  localparam int unsigned DEPTHS[SHAPES] = '{128, 256, 128, 256, 32, 512, 32, 512};
  localparam int unsigned WIDTHS[SHAPES] = '{64, 64, 27, 26, 64, 64, 29, 25};

  bit run[SHAPES];

  for (genvar i = 0; i < SHAPES; i++) begin : g_shape
    tb_ram #(
        .DEPTH(DEPTHS[i]),
        .WIDTH(WIDTHS[i])
    ) u_tb (
        .i_run(run[i])
    );
  end

  initial begin
    string shape;
    bit found;

    found = 1'b0;
    if (!$value$plusargs("shape=%s", shape)) $fatal(1, "no +shape=DEPTHxWIDTH given");
    for (int unsigned i = 0; i < SHAPES; i++) begin
      if (shape == $sformatf("%0dx%0d", DEPTHS[i], WIDTHS[i])) begin
        run[i] = 1'b1;
        found  = 1'b1;
      end
    end
    if (!found) $fatal(1, "shape %s is not built", shape);
  end

endmodule
