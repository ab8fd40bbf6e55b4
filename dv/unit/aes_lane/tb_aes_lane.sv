// AES lane testbench

`include "orb_aes_farm.vh"
`include "orb_openssl_dpi.svh"

module tb_aes_lane;
  import orb_aes_tb_pkg::*;

  localparam int LATENCY = `ORB_AES_LANE_LATENCY;
  localparam int MAX_CYCLES = 200000;

  bit clk;
  logic adv_next;
  logic adv = 1'b0;
  logic [127:0] in_block;
  logic [255:0] in_key;
  logic in_k256;
  wire [127:0] out_block;

  orb_aes_lane dut (
      .clk      (clk),
      .adv_next (adv_next),
      .in_block (in_block),
      .in_key   (in_key),
      .in_k256  (in_k256),
      .out_block(out_block)
  );

  always #5 clk = ~clk;

  // Follow the lane's own enable, one cycle behind adv_next
  always @(posedge clk) adv <= adv_next;

  class lane_item;
    bit k256;
    bit [255:0] key;
    bit [127:0] block;
    bit [127:0] expected;
    string origin;
  endclass

  // Reference from OpenSSL
  function automatic bit [127:0] reference(bit k256, bit [255:0] key, bit [127:0] block);
    bit [127:0] result;
    if (orb_dpi_aes_block(k256 ? 256 : 128, key, block, result) != 1) begin
      $display("FAIL: OpenSSL AES call failed");
      $finish;
    end
    return result;
  endfunction

  lane_item stimulus[$];
  lane_item history[$];
  int errors = 0;
  int checks = 0;
  int kat_checks = 0;

  // Read the FIPS 197 vectors
  task automatic load_kat(string path);
    int file;
    int key_bits;
    bit [255:0] key;
    bit [127:0] plain;
    bit [127:0] cipher;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end
    while ($fgets(line, file)) begin
      lane_item item;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%d %h %h %h", key_bits, key, plain, cipher) != 4) begin
        $display("FAIL: bad line in %s: %s", path, line);
        $finish;
      end
      item = new;
      item.k256 = key_bits == 256;
      item.key = item.k256 ? key : key << 128;
      item.block = plain;
      item.expected = cipher;
      item.origin = "kat";
      if (reference(item.k256, item.key, item.block) != cipher) begin
        $display("FAIL: OpenSSL disagrees with the vector file on %s", line);
        errors++;
      end
      stimulus.push_back(item);
    end
    $fclose(file);
    $display("loaded %0d known-answer vectors from %s", stimulus.size(), path);
  endtask

  initial begin
    string seed_name;
    string kat_path;
    int blocks;
    int stall_percent;
    int cycle = 0;
    int edges = 0;
    int total;
    int kat_total;
    aes_rng rng;

    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "lane_default";
    if (!$value$plusargs("kat=%s", kat_path)) kat_path = "dv/tests/cases/aes_fips197_kat.txt";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 4000;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 30;
    rng = new(seed_name);
    $display("seed %s, %0d random blocks, %0d%% stalls", seed_name, blocks, stall_percent);

    load_kat(kat_path);
    kat_total = stimulus.size();

    // Make random keys and blocks for both key lengths
    for (int i = 0; i < blocks; i++) begin
      lane_item item;
      item = new;
      item.k256 = rng.chance(50);
      item.key = {rng.block(), rng.block()};
      item.block = rng.chance(10) ? 128'(i) : rng.block();
      item.expected = reference(item.k256, item.key, item.block);
      item.origin = "random";
      stimulus.push_back(item);
    end

    adv_next = 0;
    in_block = '0;
    in_key = '0;
    in_k256 = 0;

    total = stimulus.size();
    while (checks < total) begin
      @(negedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) begin
        $display("FAIL: watchdog after %0d cycles", cycle);
        $finish;
      end

      // Check the block at the lane output, stable across stalls
      if (edges >= LATENCY) begin
        lane_item item;
        item = history[edges-LATENCY];
        if (out_block !== item.expected) begin
          errors++;
          if (errors <= 10)
            $display("ERROR cycle %0d: %s k256=%0d key=%h in=%h out=%h expected=%h", cycle,
                     item.origin, item.k256, item.key, item.block, out_block, item.expected);
        end
      end

      // Drive the next block on an advancing cycle, choosing the enable a cycle ahead
      adv_next = !rng.chance(stall_percent);
      if (adv) begin
        lane_item item;
        if (edges >= LATENCY) begin
          checks++;
          if (history[edges-LATENCY].origin == "kat") kat_checks++;
          if (checks % 1000 == 0) $display("checked %0d blocks", checks);
        end
        if (stimulus.size() > 0) begin
          item = stimulus.pop_front();
        end else begin
          item = new;
          item.k256 = rng.chance(50);
          item.key = {rng.block(), rng.block()};
          item.block = rng.block();
          item.expected = reference(item.k256, item.key, item.block);
          item.origin = "flush";
        end
        in_block = item.block;
        in_key = item.key;
        in_k256 = item.k256;
        history.push_back(item);
        edges++;
      end else begin
        in_block = rng.block();
        in_key = {rng.block(), rng.block()};
        in_k256 = rng.chance(50);
      end
    end

    if (kat_checks != kat_total || kat_total == 0) begin
      $display("ERROR: %0d of %0d known-answer vectors checked", kat_checks, kat_total);
      errors++;
    end
    $display("%0d blocks checked (%0d known-answer), %0d errors", checks, kat_checks, errors);
    if (errors == 0 && checks == total) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
