// Simulation models of the ASAP7 fakeram7 and fakeregfile macros, for the ARL_ASAP7_MACROS build.
// Read data is random after any cycle without a read, so a wrapper that relies on it fails.

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [38:0] mem[2048];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  logic [255:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [31:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [33:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [33:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [63:0] mem[128];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  logic [255:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_64x21 (
    output logic [20:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [20:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [20:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_64x25 (
    output logic [24:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [24:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [24:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [27:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [27:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [ 6:0] raddr_in,
    input  logic        ren_in,
    input  logic [ 6:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  logic [63:0] mem[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    input  logic [ 5:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  logic [63:0] mem[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input  logic [ 4:0] raddr_in,
    input  logic        ren_in,
    input  logic [ 4:0] waddr_in,
    input  logic        wen_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  logic [45:0] mem[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
