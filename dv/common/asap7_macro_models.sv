// Simulation models of the ASAP7 fake RAM macros, written to the pin names of their LEF and
// Liberty views. The platform's Verilog for the 64x64 and 128x64 register files has one-port pins
// that do not match their LEF, so we do not use it. Read data is undefined after every cycle
// without a read, which is stricter than the platform models, so the wrappers must hold it.

module cbd_fakeram7_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    output logic [        WIDTH-1:0] rd_out,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic                     we_in,
    input  logic [        WIDTH-1:0] wd_in,
    input  logic                     clk,
    input  logic                     ce_in
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem_r[addr_in] : 'x;
  end

endmodule

module cbd_fakeregfile_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    output logic [        WIDTH-1:0] rdata_out,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    input  logic                     ren_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic                     wen_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     wclk
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem_r[raddr_in] : 'x;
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
  cbd_fakeram7_model #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_64x25 (
    output logic [24:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [24:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  cbd_fakeram7_model #(
      .DEPTH(64),
      .WIDTH(25)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [27:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  cbd_fakeram7_model #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);
  cbd_fakeram7_model #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  cbd_fakeram7_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  cbd_fakeram7_model #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [33:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  cbd_fakeram7_model #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);
  cbd_fakeram7_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  cbd_fakeram7_model #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input  logic [ 4:0] raddr_in,
    input  logic        ren_in,
    input  logic [45:0] wdata_in,
    input  logic [ 4:0] waddr_in,
    input  logic        wen_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);
  cbd_fakeregfile_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in (raddr_in),
      .ren_in   (ren_in),
      .wdata_in (wdata_in),
      .waddr_in (waddr_in),
      .wen_in   (wen_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .wclk     (wclk)
  );
endmodule

module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    input  logic [63:0] wdata_in,
    input  logic [ 5:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);
  cbd_fakeregfile_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in (raddr_in),
      .ren_in   (ren_in),
      .wdata_in (wdata_in),
      .waddr_in (waddr_in),
      .wen_in   (wen_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .wclk     (wclk)
  );
endmodule

module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [ 6:0] raddr_in,
    input  logic        ren_in,
    input  logic [63:0] wdata_in,
    input  logic [ 6:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);
  cbd_fakeregfile_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in (raddr_in),
      .ren_in   (ren_in),
      .wdata_in (wdata_in),
      .waddr_in (waddr_in),
      .wen_in   (wen_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .wclk     (wclk)
  );
endmodule
