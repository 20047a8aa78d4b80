// AXI4-Lite register bus tasks with random response backpressure, shared by the register testbenches

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe = 4'hF);
    /*verilator no_inline_task*/
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strobe;
    #4;
    while (!(s_axil_awready && s_axil_wready)) begin
      if (s_axil_awready != s_axil_wready) fail("address and data ready differ");
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = ($urandom % 2) == 0;
    while (!s_axil_bvalid || !s_axil_bready) begin
      @(negedge clk);
      s_axil_bready = ($urandom % 2) == 0;
    end
    if (s_axil_bresp != 2'b00) fail($sformatf("write to %h answered %0d", addr, s_axil_bresp));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    #4;
    while (!s_axil_arready) begin
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = ($urandom % 2) == 0;
    while (!s_axil_rvalid || !s_axil_rready) begin
      @(negedge clk);
      s_axil_rready = ($urandom % 2) == 0;
    end
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00) fail($sformatf("read of %h answered %0d", addr, s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask
