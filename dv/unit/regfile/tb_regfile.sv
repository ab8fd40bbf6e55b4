// Register file unit testbench

module tb_regfile;

  parameter int DEPTH = 16;
  parameter int WIDTH = 8;
  parameter int ADDR_W = 4;
  parameter int RD_PORTS = 1;
  parameter int WR_PORTS = 1;
  parameter int RESET = 1;
  parameter int RESET_WORD = 0;
  parameter int CYCLES = 20000;

  localparam logic [WIDTH-1:0] RESET_VALUE = WIDTH'({4{RESET_WORD[31:0]}});
  localparam int SPAN = 1 << ADDR_W;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [RD_PORTS*ADDR_W-1:0] rd_addr;
  logic [RD_PORTS*WIDTH-1:0] rd_data;
  logic [WR_PORTS-1:0] wr_en;
  logic [WR_PORTS*ADDR_W-1:0] wr_addr;
  logic [WR_PORTS*WIDTH-1:0] wr_data;

  orb_regfile #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .ADDR_W     (ADDR_W),
      .RD_PORTS   (RD_PORTS),
      .WR_PORTS   (WR_PORTS),
      .RESET      (RESET),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  always #5 clk = ~clk;

  // Reference model, an entry unknown until reset or written
  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];

  int errors = 0;
  int reads_checked[RD_PORTS];
  int writes_done[WR_PORTS];
  int port_wins[WR_PORTS];
  int collisions = 0;
  int ignored_writes = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic int random_address(bit may_leave);
    if (may_leave && SPAN > DEPTH && $urandom_range(0, 9) == 0)
      return $urandom_range(DEPTH, SPAN - 1);
    if ($urandom_range(0, 2) == 0) return $urandom_range(0, (DEPTH < 3 ? DEPTH : 3) - 1);
    return $urandom_range(0, DEPTH - 1);
  endfunction

  // Compare every read port with the model
  task automatic check_reads();
    int addr;
    #1;
    for (int port = 0; port < RD_PORTS; port++) begin
      addr = int'(rd_addr[port*ADDR_W+:ADDR_W]);
      if (addr < DEPTH && known[addr]) begin
        reads_checked[port]++;
        if (rd_data[port*WIDTH+:WIDTH] !== model[addr]) begin
          errors++;
          if (errors <= 10)
            $display(
                "ERROR %0t: read port %0d entry %0d reads %h, expected %h",
                $time,
                port,
                addr,
                rd_data[port*WIDTH+:WIDTH],
                model[addr]
            );
        end
      end
    end
  endtask

  // Apply the cycle's writes to the model at the clock edge
  task automatic clock_model();
    int addr;
    int winner[DEPTH];
    @(posedge clk);
    for (int k = 0; k < DEPTH; k++) winner[k] = -1;
    if (rst && RESET != 0) begin
      for (int k = 0; k < DEPTH; k++) begin
        model[k] = RESET_VALUE;
        known[k] = 1'b1;
      end
    end else begin
      for (int port = 0; port < WR_PORTS; port++) begin
        if (!wr_en[port]) continue;
        addr = int'(wr_addr[port*ADDR_W+:ADDR_W]);
        if (addr >= DEPTH) begin
          ignored_writes++;
          continue;
        end
        if (winner[addr] >= 0) collisions++;
        winner[addr] = port;
        writes_done[port]++;
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (winner[k] < 0) continue;
        model[k] = wr_data[winner[k]*WIDTH+:WIDTH];
        known[k] = 1'b1;
        port_wins[winner[k]]++;
      end
    end
  endtask

  task automatic idle();
    wr_en = '0;
    for (int port = 0; port < RD_PORTS; port++)
      rd_addr[port*ADDR_W+:ADDR_W] = ADDR_W'(random_address(1));
  endtask

  task automatic step();
    check_reads();
    clock_model();
    @(negedge clk);
  endtask

  // Read every entry through every read port
  task automatic sweep_reads();
    for (int k = 0; k < DEPTH; k++) begin
      idle();
      for (int port = 0; port < RD_PORTS; port++) rd_addr[port*ADDR_W+:ADDR_W] = ADDR_W'(k);
      step();
    end
  endtask

  task automatic random_traffic(int cycles, bit with_reset);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      rst = with_reset && $urandom_range(0, 499) == 0;
      for (int port = 0; port < RD_PORTS; port++)
      rd_addr[port*ADDR_W+:ADDR_W] = ADDR_W'(random_address(1));
      for (int port = 0; port < WR_PORTS; port++) begin
        wr_en[port] = $urandom_range(0, 2) != 0;
        wr_addr[port*ADDR_W+:ADDR_W] = ADDR_W'(random_address(1));
        wr_data[port*WIDTH+:WIDTH] = random_word();
      end
      step();
    end
    rst = 1'b0;
  endtask

  int seed;
  int missing;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display(
        "tb_regfile: DEPTH %0d WIDTH %0d ADDR_W %0d, %0d read and %0d write ports, RESET %0d, seed %0d",
        DEPTH, WIDTH, ADDR_W, RD_PORTS, WR_PORTS, RESET, seed);
    wr_data = '0;
    wr_addr = '0;
    idle();
    @(negedge clk);

    // Reset with writes offered, which a resettable file ignores
    $display("tb_regfile: reset");
    rst = 1'b1;
    for (int cycle = 0; cycle < 3; cycle++) begin
      for (int port = 0; port < WR_PORTS; port++) begin
        wr_en[port] = 1'b1;
        wr_addr[port*ADDR_W+:ADDR_W] = ADDR_W'(random_address(0));
        wr_data[port*WIDTH+:WIDTH] = random_word();
      end
      step();
    end
    rst = 1'b0;
    idle();
    sweep_reads();

    // Write every entry through each write port, then read it back
    $display("tb_regfile: directed writes per port");
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int k = 0; k < DEPTH; k++) begin
        idle();
        wr_en[port] = 1'b1;
        wr_addr[port*ADDR_W+:ADDR_W] = ADDR_W'(k);
        wr_data[port*WIDTH+:WIDTH] = random_word();
        step();
      end
      idle();
      sweep_reads();
    end

    // Same entry on every subset of write ports in one cycle
    $display("tb_regfile: same-entry writes");
    for (int mask = 1; mask < (1 << WR_PORTS); mask++) begin
      for (int k = 0; k < DEPTH; k++) begin
        idle();
        for (int port = 0; port < WR_PORTS; port++) begin
          wr_en[port] = mask[port];
          wr_addr[port*ADDR_W+:ADDR_W] = ADDR_W'(k);
          wr_data[port*WIDTH+:WIDTH] = random_word();
        end
        for (int port = 0; port < RD_PORTS; port++) rd_addr[port*ADDR_W+:ADDR_W] = ADDR_W'(k);
        step();
      end
      idle();
      sweep_reads();
    end

    // Random traffic, then random traffic with resets
    $display("tb_regfile: random traffic");
    random_traffic(CYCLES / 2, 1'b0);
    $display("tb_regfile: random traffic with resets");
    random_traffic(CYCLES / 2, 1'b1);
    idle();
    sweep_reads();

    // Every read port checked and every write port seen winning
    missing = 0;
    for (int port = 0; port < RD_PORTS; port++) begin
      $display("tb_regfile: read port %0d, %0d reads checked", port, reads_checked[port]);
      if (reads_checked[port] < DEPTH) missing++;
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      $display("tb_regfile: write port %0d, %0d writes, %0d won", port, writes_done[port],
               port_wins[port]);
      if (port_wins[port] == 0) missing++;
    end
    $display("tb_regfile: %0d same-entry collisions, %0d writes beyond the table", collisions,
             ignored_writes);
    if (WR_PORTS > 1 && collisions == 0) missing++;
    if (missing != 0) begin
      $display("FAIL %0d ports or cases not exercised", missing);
    end else if (errors != 0) begin
      $display("FAIL %0d mismatches", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
