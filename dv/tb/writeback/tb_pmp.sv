// PMP checker against a byte-range model of the privileged specification.
module tb_pmp;
  import gs_pkg::*;

  localparam int unsigned RANDOM_CHECKS = 20000;

  gs_pmp_if pmp ();

  word_t addr;
  priv_e priv;
  logic  read;
  logic  write;
  logic  exec;
  logic  allow;

  int unsigned checks;
  int unsigned errors;
  logic [63:0] rng_state;

  gs_pmp u_dut (
      .pmp    (pmp),
      .addr_i (addr),
      .priv_i (priv),
      .read_i (read),
      .write_i(write),
      .exec_i (exec),
      .allow_o(allow)
  );

  // SEEDS AND RANDOM NUMBERS
  function automatic logic [63:0] seed_of(input string name);
    logic [63:0] hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ 64'(name[i])) * 64'h0000_0100_0000_01b3;
    end
    return hash;
  endfunction

  function automatic logic [31:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  // REFERENCE MODEL
  // Regions are byte ranges over the 34-bit physical space, as the
  // privileged specification defines them, and the first match decides.
  function automatic logic [35:0] napot_size(input logic [31:0] value);
    int unsigned ones;
    ones = 0;
    while (ones < 32 && value[ones]) ones++;
    return 36'(1) << (ones + 3);
  endfunction

  function automatic logic ref_allow(input logic [31:0] address, input priv_e mode,
                                     input logic want_read, input logic want_write,
                                     input logic want_exec);
    logic [35:0] byte_address;
    byte_address = 36'(address);
    for (int i = 0; i < NUM_PMP; i++) begin
      logic [7:0] config_byte;
      logic [35:0] base;
      logic [35:0] limit;
      logic matched;
      config_byte = pmp.cfg[i];
      matched = 1'b0;
      case (config_byte[4:3])
        2'd1: begin
          base    = (i == 0) ? 36'd0 : (36'(pmp.addr[i-1]) << 2);
          limit   = 36'(pmp.addr[i]) << 2;
          matched = (byte_address >= base) && (byte_address < limit);
        end
        2'd2: begin
          base    = 36'(pmp.addr[i]) << 2;
          matched = (byte_address >= base) && (byte_address < base + 36'd4);
        end
        2'd3: begin
          limit   = napot_size(pmp.addr[i]);
          base    = (36'(pmp.addr[i]) << 2) & ~(limit - 36'd1);
          matched = (byte_address >= base) && (byte_address < base + limit);
        end
        default: matched = 1'b0;
      endcase
      if (matched) begin
        if (mode == PRIV_M && !config_byte[7]) return 1'b1;
        if (want_read && !config_byte[0]) return 1'b0;
        if (want_write && !config_byte[1]) return 1'b0;
        if (want_exec && !config_byte[2]) return 1'b0;
        return 1'b1;
      end
    end
    return mode == PRIV_M;
  endfunction

  // CHECK ONE ACCESS
  task automatic check(input logic [31:0] address, input priv_e mode, input logic [2:0] kind,
                       input string label);
    logic expected;
    addr  = address;
    priv  = mode;
    read  = kind[0];
    write = kind[1];
    exec  = kind[2];
    #1;
    expected = ref_allow(address, mode, kind[0], kind[1], kind[2]);
    checks++;
    if (allow !== expected) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL %s: addr %h priv %0d rwx %b allow %b expected %b", label, address, mode,
                 {kind[0], kind[1], kind[2]}, allow, expected);
      end
    end
  endtask

  task automatic clear_regions();
    for (int i = 0; i < NUM_PMP; i++) begin
      pmp.cfg[i]  = '0;
      pmp.addr[i] = '0;
    end
  endtask

  task automatic expect_allow(input logic [31:0] address, input priv_e mode,
                              input logic [2:0] kind, input logic expected, input string label);
    check(address, mode, kind, label);
    if (allow !== expected) begin
      errors++;
      $display("FAIL %s: directed expectation %b, got %b", label, expected, allow);
    end
  endtask

  // DIRECTED CASES
  localparam logic [2:0] KIND_R = 3'b001;
  localparam logic [2:0] KIND_W = 3'b010;
  localparam logic [2:0] KIND_X = 3'b100;

  task automatic directed();
    clear_regions();
    expect_allow(32'h2000_0000, PRIV_M, KIND_W, 1'b1, "no region, M");
    expect_allow(32'h2000_0000, PRIV_U, KIND_R, 1'b0, "no region, U");

    // TOR from zero and stacked
    pmp.cfg[0]  = 8'b0_00_01_011;
    pmp.addr[0] = 32'h0800_0000;  // below 0x2000_0000
    pmp.cfg[1]  = 8'b0_00_01_100;
    pmp.addr[1] = 32'h0800_1000;
    expect_allow(32'h1fff_fffc, PRIV_U, KIND_W, 1'b1, "TOR 0 top word");
    expect_allow(32'h2000_0000, PRIV_U, KIND_W, 1'b0, "TOR 1 no write");
    expect_allow(32'h2000_0000, PRIV_U, KIND_X, 1'b1, "TOR 1 exec");
    expect_allow(32'h2000_4000, PRIV_U, KIND_X, 1'b0, "TOR 1 end exclusive");

    // NA4 in front of a NAPOT that covers it
    clear_regions();
    pmp.cfg[2]  = 8'b0_00_10_000;
    pmp.addr[2] = 32'h0c00_0001;  // 0x3000_0004
    pmp.cfg[3]  = 8'b0_00_11_011;
    pmp.addr[3] = 32'h0c00_01ff;  // 0x3000_0000, 4 KiB
    expect_allow(32'h3000_0004, PRIV_U, KIND_R, 1'b0, "NA4 wins");
    expect_allow(32'h3000_0008, PRIV_U, KIND_R, 1'b1, "NAPOT below");
    expect_allow(32'h3000_0ffc, PRIV_U, KIND_W, 1'b1, "NAPOT last word");
    expect_allow(32'h3000_1000, PRIV_U, KIND_R, 1'b0, "NAPOT past end");

    // Lock applies to M
    pmp.cfg[2] = 8'b1_00_10_000;
    expect_allow(32'h3000_0004, PRIV_M, KIND_R, 1'b0, "locked NA4 denies M");
    pmp.cfg[2] = 8'b0_00_10_000;
    expect_allow(32'h3000_0004, PRIV_M, KIND_R, 1'b1, "unlocked NA4 allows M");

    // Whole space NAPOT
    clear_regions();
    pmp.cfg[15]  = 8'b1_00_11_101;
    pmp.addr[15] = 32'hffff_ffff;
    expect_allow(32'hffff_fffc, PRIV_M, KIND_W, 1'b0, "whole space locked no write");
    expect_allow(32'h0000_0000, PRIV_U, KIND_X, 1'b1, "whole space exec");

    // TOR with base above top never matches
    clear_regions();
    pmp.cfg[4]  = 8'b0_00_01_111;
    pmp.addr[3] = 32'h0400_0000;
    pmp.addr[4] = 32'h0200_0000;
    expect_allow(32'h0c00_0000, PRIV_U, KIND_R, 1'b0, "empty TOR");
  endtask

  // RANDOM REGIONS
  // Region addresses cluster near a few anchors so that ranges overlap and
  // accesses land on their edges.
  function automatic logic [31:0] anchor(input int unsigned index);
    case (index % 4)
      0: return 32'h0400_0000;  // ITCM
      1: return 32'h0800_0000;  // DTCM
      2: return 32'h1000_0000;  // AXI memory
      default: return 32'h2000_0000;  // AXI devices
    endcase
  endfunction

  task automatic random_regions(input string seed_name);
    rng_state = seed_of(seed_name);
    for (int round = 0; round < RANDOM_CHECKS / 50; round++) begin
      for (int i = 0; i < NUM_PMP; i++) begin
        logic [31:0] value;
        logic [31:0] pick;
        pick  = next_random();
        value = anchor(32'(pick[3:0])) + (next_random() & 32'h0000_0fff);
        if (pick[5:4] == 2'd3) begin
          // NAPOT of random size: clear the low bits, then set a run of ones
          int unsigned ones;
          ones  = 32'(pick[12:8]) % 20;
          value = (value & ~((32'd1 << (ones + 1)) - 1)) | ((32'd1 << ones) - 1);
        end
        if (pick[31:28] == 4'hf) value = 32'hffff_ffff;
        pmp.addr[i] = value;
        pmp.cfg[i]  = {pick[16], 2'b00, pick[18:17], pick[21:19]};
      end
      for (int access = 0; access < 50; access++) begin
        logic [31:0] pick;
        logic [31:0] address;
        logic [3:0] region;
        pick    = next_random();
        region  = pick[3:0];
        address = (pmp.addr[region] << 2) + {{28{pick[7]}}, pick[7:4]} * 4;
        if (pick[9:8] == 2'd0) address = next_random();
        check(address, pick[10] ? PRIV_M : PRIV_U, pick[13:11], seed_name);
      end
    end
  endtask

  initial begin
    checks = 0;
    errors = 0;
    clear_regions();
    directed();
    random_regions("pmp-napot-edges");
    random_regions("pmp-tor-stack");
    random_regions("pmp-locked-mix");
    if (errors == 0 && checks > RANDOM_CHECKS) begin
      $display("PASS tb_pmp: %0d checks", checks);
    end else begin
      $display("FAIL tb_pmp: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
