// Gate-level testbench of the synthesized top, for Icarus
`timescale 1ns / 10ps

module tb_cbd_gate;

  localparam integer NUM_LINKS = 8;
  localparam integer AXIL_ADDR_W = 16;
  localparam integer HOST_ADDR_W = 64;
  localparam integer AXI_DATA_W = 128;
  localparam integer AXI_ID_W = 4;
  localparam integer RESET_CYCLES = 16;
  localparam integer ACCESS_TIMEOUT = 10_000;
  localparam integer ACCESSES_MAX = 4096;
  localparam integer MESSAGES_MAX = 20;

  localparam [15:0] ADDR_LM_SIZE = 16'h108;
  localparam [15:0] ADDR_FR_SIZE = 16'h128;
  localparam [1:0] RESP_OKAY = 2'b00;

  // Clock, cycle count and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg signed [63:0] cycle = -RESET_CYCLES;

  always #1.111 clk = ~clk;

  // As in the RTL testbench, cycle is the number of the current rising edge and cycle 0 is the
  // first one out of reset.
  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk) rst_n <= (cycle + 1 >= 0);

  // DUT ports
  reg  [NUM_LINKS-1:0]      link_tvalid = '0;
  wire [NUM_LINKS-1:0]      link_tready;
  reg  [NUM_LINKS*64-1:0]   link_tdata = '0;
  reg                       time_sync = 1'b0;

  reg                       axil_awvalid = 1'b0;
  wire                      axil_awready;
  reg  [AXIL_ADDR_W-1:0]    axil_awaddr = '0;
  reg                       axil_wvalid = 1'b0;
  wire                      axil_wready;
  reg  [31:0]               axil_wdata = '0;
  reg  [3:0]                axil_wstrb = '0;
  wire                      axil_bvalid;
  reg                       axil_bready = 1'b0;
  wire [1:0]                axil_bresp;
  reg                       axil_arvalid = 1'b0;
  wire                      axil_arready;
  reg  [AXIL_ADDR_W-1:0]    axil_araddr = '0;
  wire                      axil_rvalid;
  reg                       axil_rready = 1'b0;
  wire [31:0]               axil_rdata;
  wire [1:0]                axil_rresp;

  wire                      axi_awvalid;
  wire [AXI_ID_W-1:0]       axi_awid;
  wire [HOST_ADDR_W-1:0]    axi_awaddr;
  wire [7:0]                axi_awlen;
  wire [2:0]                axi_awsize;
  wire [1:0]                axi_awburst;
  wire [3:0]                axi_awcache;
  wire [2:0]                axi_awprot;
  wire                      axi_wvalid;
  wire [AXI_DATA_W-1:0]     axi_wdata;
  wire [AXI_DATA_W/8-1:0]   axi_wstrb;
  wire                      axi_wlast;
  wire                      axi_bready;
  wire                      irq;

  // There is no host memory here, so the memory is always ready and never answers. Any burst
  // at all is an error, because the scenarios we run leave both rings unset.
  cbd_top dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_link_tvalid (link_tvalid),
    .o_link_tready (link_tready),
    .i_link_tdata  (link_tdata),
    .i_time_sync   (time_sync),
    .i_axil_awvalid(axil_awvalid),
    .o_axil_awready(axil_awready),
    .i_axil_awaddr (axil_awaddr),
    .i_axil_wvalid (axil_wvalid),
    .o_axil_wready (axil_wready),
    .i_axil_wdata  (axil_wdata),
    .i_axil_wstrb  (axil_wstrb),
    .o_axil_bvalid (axil_bvalid),
    .i_axil_bready (axil_bready),
    .o_axil_bresp  (axil_bresp),
    .i_axil_arvalid(axil_arvalid),
    .o_axil_arready(axil_arready),
    .i_axil_araddr (axil_araddr),
    .o_axil_rvalid (axil_rvalid),
    .i_axil_rready (axil_rready),
    .o_axil_rdata  (axil_rdata),
    .o_axil_rresp  (axil_rresp),
    .o_axi_awvalid (axi_awvalid),
    .i_axi_awready (1'b1),
    .o_axi_awid    (axi_awid),
    .o_axi_awaddr  (axi_awaddr),
    .o_axi_awlen   (axi_awlen),
    .o_axi_awsize  (axi_awsize),
    .o_axi_awburst (axi_awburst),
    .o_axi_awcache (axi_awcache),
    .o_axi_awprot  (axi_awprot),
    .o_axi_wvalid  (axi_wvalid),
    .i_axi_wready  (1'b1),
    .o_axi_wdata   (axi_wdata),
    .o_axi_wstrb   (axi_wstrb),
    .o_axi_wlast   (axi_wlast),
    .i_axi_bvalid  (1'b0),
    .o_axi_bready  (axi_bready),
    .i_axi_bid     ('0),
    .i_axi_bresp   (2'b00),
    .o_irq         (irq)
  );

  integer errors = 0;

  task automatic error(input string message);
    begin
      errors = errors + 1;
      if (errors <= MESSAGES_MAX) $display("ERROR %0d tb: %0s", cycle, message);
    end
  endtask

  // Control outputs known from the first edge out of reset. The AXI4 burst attributes are
  // constants of the DMA, so they are checked in every cycle too.
  wire [NUM_LINKS+8:0] control = {link_tready, axil_awready, axil_wready, axil_bvalid,
                                  axil_arready, axil_rvalid, axi_awvalid, axi_wvalid, axi_bready,
                                  irq};
  wire [AXI_ID_W+AXI_DATA_W/8+11:0] attributes = {axi_awid, axi_awsize, axi_awburst, axi_awcache,
                                                  axi_awprot, axi_wstrb};
  reg signed [63:0] first_unknown = -1;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && cycle >= 0) begin
      if (^control === 1'bx) begin
        if (first_unknown < 0) first_unknown = cycle;
        error($sformatf({"control output unknown: tready %b, axil aw %b w %b b %b ar %b r %b, ",
                         "axi aw %b w %b b %b, irq %b"}, link_tready, axil_awready, axil_wready,
                        axil_bvalid, axil_arready, axil_rvalid, axi_awvalid, axi_wvalid,
                        axi_bready, irq));
      end
      if (^attributes === 1'bx) begin
        if (first_unknown < 0) first_unknown = cycle;
        error($sformatf("AXI4 attribute unknown: id %b size %b burst %b cache %b prot %b strb %h",
                        axi_awid, axi_awsize, axi_awburst, axi_awcache, axi_awprot, axi_wstrb));
      end
      if (axil_bvalid === 1'b1 && ^axil_bresp === 1'bx) error("BRESP unknown");
      if (axil_rvalid === 1'b1 && ^{axil_rdata, axil_rresp} === 1'bx) error("RDATA unknown");
      if (axi_awvalid === 1'b1 && ^{axi_awaddr, axi_awlen} === 1'bx) error("AWADDR unknown");
      if (axi_wvalid === 1'b1 && ^{axi_wdata, axi_wlast} === 1'bx) error("WDATA unknown");
      if (axi_awvalid === 1'b1 || axi_wvalid === 1'b1) error("DMA burst with no host memory");
    end
  end

  // Stimulus
  reg signed [63:0] access_cycle[0:ACCESSES_MAX-1];
  reg               access_write[0:ACCESSES_MAX-1];
  reg [15:0]        access_addr[0:ACCESSES_MAX-1];
  reg [31:0]        access_data[0:ACCESSES_MAX-1];
  reg [3:0]         access_strb[0:ACCESSES_MAX-1];
  integer           access_count = 0;
  reg signed [63:0] end_cycle = -1;
  integer           load_errors = 0;

  task automatic load(input [8*256-1:0] path);
    integer file;
    integer line_number;
    integer fields;
    reg [8*512-1:0] line;
    string keyword;
    string kind;
    string response;
    reg signed [63:0] number;
    reg [63:0] address;
    reg [63:0] data;
    reg [63:0] strobe;
    begin
      file = $fopen(path, "r");
      if (file == 0) begin
        $display("ERROR tb: cannot open stimulus %0s", path);
        load_errors = load_errors + 1;
      end else begin
        line_number = 0;
        while (!$feof(file)) begin
          line = 0;
          if ($fgets(line, file) != 0) begin
            line_number = line_number + 1;
            keyword = "";
            fields = $sscanf(line, "%s", keyword);
            if (fields <= 0 || keyword.substr(0, 0) == "#") begin
            end else if (keyword == "reg") begin
              strobe = 4'hF;
              fields = $sscanf(line, "reg %d %s %d %d %s %d", number, kind, address, data, response,
                               strobe);
              if (fields < 3 || access_count == ACCESSES_MAX || (kind != "W" && kind != "R")) begin
                $display("ERROR tb: stimulus line %0d not understood", line_number);
                load_errors = load_errors + 1;
              end else begin
                access_cycle[access_count] = number;
                access_write[access_count] = (kind == "W");
                access_addr[access_count] = address[15:0];
                access_data[access_count] = data[31:0];
                access_strb[access_count] = strobe[3:0];
                access_count = access_count + 1;
              end
            end else if (keyword == "end") begin
              fields = $sscanf(line, "end %d", number);
              end_cycle = number;
            end else if (keyword == "build" || keyword == "frame_len_min" || keyword == "mem" ||
                         keyword == "host") begin
              // The runner matches these lines to the netlist
            end else begin
              // Link words, sync pulses and resets need the full testbench
              $display("ERROR tb: stimulus line %0d (%0s) is not supported at gate level",
                       line_number, keyword);
              load_errors = load_errors + 1;
            end
          end
        end
        $fclose(file);
        if (end_cycle < 0) begin
          $display("ERROR tb: stimulus has no end line");
          load_errors = load_errors + 1;
        end
      end
    end
  endtask

  // Register accesses, one at a time, started on the negative edge before their cycle
  integer active_cycles = 0;

  task automatic write_register(input [15:0] addr, input [31:0] data, input [3:0] strb,
                                output [1:0] resp);
    reg address_done;
    reg data_done;
    begin
      address_done = 1'b0;
      data_done = 1'b0;
      active_cycles = 0;
      @(negedge clk);
      axil_awvalid = 1'b1;
      axil_awaddr = addr;
      axil_wvalid = 1'b1;
      axil_wdata = data;
      axil_wstrb = strb;
      axil_bready = 1'b1;
      resp = 2'bxx;
      while (resp === 2'bxx && active_cycles < ACCESS_TIMEOUT) begin
        @(posedge clk);
        active_cycles = active_cycles + 1;
        if (axil_awvalid && axil_awready === 1'b1) address_done = 1'b1;
        if (axil_wvalid && axil_wready === 1'b1) data_done = 1'b1;
        if (axil_bvalid === 1'b1) resp = axil_bresp;
        @(negedge clk);
        if (address_done) axil_awvalid = 1'b0;
        if (data_done) axil_wvalid = 1'b0;
      end
      axil_awvalid = 1'b0;
      axil_wvalid = 1'b0;
      axil_bready = 1'b0;
    end
  endtask

  task automatic read_register(input [15:0] addr, output [31:0] data, output [1:0] resp);
    reg address_done;
    reg done;
    begin
      address_done = 1'b0;
      done = 1'b0;
      active_cycles = 0;
      data = 32'bx;
      resp = 2'bxx;
      @(negedge clk);
      axil_arvalid = 1'b1;
      axil_araddr = addr;
      axil_rready = 1'b1;
      while (!done && active_cycles < ACCESS_TIMEOUT) begin
        @(posedge clk);
        active_cycles = active_cycles + 1;
        if (axil_arvalid && axil_arready === 1'b1) address_done = 1'b1;
        if (axil_rvalid === 1'b1) begin
          data = axil_rdata;
          resp = axil_rresp;
          done = 1'b1;
        end
        @(negedge clk);
        if (address_done) axil_arvalid = 1'b0;
      end
      axil_arvalid = 1'b0;
      axil_rready = 1'b0;
    end
  endtask

  // Interrupt edges, as the RTL testbench counts them
  reg signed [63:0] irq_rises[0:255];
  integer irq_count = 0;
  reg irq_previous = 1'b0;

  always @(posedge clk) begin
    if (cycle >= 0) begin
      if (irq === 1'b1 && irq_previous !== 1'b1 && irq_count < 256) begin
        irq_rises[irq_count] = cycle;
        irq_count = irq_count + 1;
      end
      irq_previous <= irq;
    end
  end

  // Run
  reg [8*256-1:0] stim_path;
  reg [8*256-1:0] out_path;
  integer out_file;
  integer index;
  reg [1:0] resp;
  reg [31:0] data;
  reg [31:0] ring_size;
  reg signed [63:0] issued;

  function automatic [8*6-1:0] response_name(input [1:0] value);
    response_name = (value == RESP_OKAY) ? "OKAY" : "SLVERR";
  endfunction

  initial begin
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("FAIL gate needs +stim=<file> and +out=<file>");
      $finish;
    end
    load(stim_path);
    if (load_errors != 0) begin
      $display("FAIL gate stimulus (%0d problems)", load_errors);
      $finish;
    end
    out_file = $fopen(out_path, "w");
    if (out_file == 0) begin
      $display("FAIL gate cannot write %0s", out_path);
      $finish;
    end

    for (index = 0; index < access_count; index = index + 1) begin
      @(posedge clk);
      while (cycle + 1 < access_cycle[index]) @(posedge clk);
      issued = cycle + 1;
      if (access_write[index]) begin
        write_register(access_addr[index], access_data[index], access_strb[index], resp);
        $fdisplay(out_file, "regwrite %0d 0x%03h %0s", issued, access_addr[index],
                  response_name(resp));
      end else begin
        read_register(access_addr[index], data, resp);
        $fdisplay(out_file, "regread %0d 0x%03h 0x%08h %0s", issued, access_addr[index], data,
                  response_name(resp));
      end
      if (active_cycles >= ACCESS_TIMEOUT) error("register access without response");
      if (^resp === 1'bx) error("register response unknown");
    end
    while (cycle < end_cycle) @(posedge clk);

    // Both rings must still be unset, because we cannot drain them here
    read_register(ADDR_LM_SIZE, ring_size, resp);
    if (ring_size !== 32'd0) error("list-mode ring set, not supported at gate level");
    read_register(ADDR_FR_SIZE, ring_size, resp);
    if (ring_size !== 32'd0) error("frame ring set, not supported at gate level");

    // The memory is always ready, so the bus never stalls
    $fdisplay(out_file, "dma_stall_ticks 0");
    for (index = 0; index < irq_count; index = index + 1) begin
      $fdisplay(out_file, "irq_rise %0d", irq_rises[index]);
    end
    $fdisplay(out_file, "cycles %0d", cycle);
    $fclose(out_file);

    $display("tb: %0d cycles, %0d register accesses", cycle, access_count);
    if (first_unknown >= 0) $display("tb: first unknown control output at %0d", first_unknown);
    else $display("tb: every control output known from the first edge out of reset");
    if (errors == 0) $display("PASS gate");
    else $display("FAIL gate (%0d testbench errors)", errors);
    $finish;
  end

endmodule
