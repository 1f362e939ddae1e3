// =============================================================================
// ew_tb_csr_tests.svh
// Register map, statistics and build option tests
// =============================================================================

class ew_tb_csr_tests extends ew_tb_tests;

  localparam bit [31:0] BUILD_DEFAULT = 32'h0000_0005;
  localparam bit [31:0] BUILD_APPEND = 32'h0000_0002;
  localparam int unsigned CSR_STALL_PCT = 30;
  localparam int unsigned BUSY_SLACK = 4;  // cycles per descriptor at each end of busy
  localparam bit [31:0] BAD_SIZES[5] = '{0, 17, 31, 33, 32'hFFFF_FFFF};

  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
  } reg_t;

  // Testbench counts at one point in time
  typedef struct {
    longint unsigned cycle;
    longint unsigned class_records[2];
    longint unsigned status_records[8];
    longint unsigned kv_bursts[2];
    longint unsigned rd_beats[2];
    longint unsigned wr_beats;
    longint unsigned descriptors;
    longint unsigned sat_elems;
  } tally_t;

  // Statistics copies as read from the port
  typedef longint unsigned stats_t[EW_STAT_COUNTERS];

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    case (test_name)
      "csr_first_cycle": begin
        name = test_name;
        t_first_cycle();
      end
      "csr_regs": begin
        name = test_name;
        t_regs();
      end
      "csr_busy": begin
        name = test_name;
        t_busy();
      end
      "csr_halt": begin
        name = test_name;
        t_halt();
      end
      "csr_stats": begin
        name = test_name;
        t_stats();
      end
      "csr_build": begin
        name = test_name;
        t_build();
      end
      default: super.run(test_name);
    endcase
  endtask

  // ===========================================================================
  // Register tables
  // ===========================================================================

  // The append bit is taken from the first BUILD read after reset, and the
  // other options are those of the default build
  function bit [31:0] build_want();
    return BUILD_DEFAULT | (env.build_reg & BUILD_APPEND);
  endfunction

  function void reset_table(ref reg_t regs[$]);
    regs = '{
        '{EW_CSR_ID, EW_ID_VALUE},
        '{EW_CSR_VERSION, EW_VERSION_VALUE},
        '{EW_CSR_BUILD, build_want()},
        '{EW_CSR_CTRL, 0},
        '{EW_CSR_STATUS, 0},
        '{EW_CSR_RESUME, 0},
        '{EW_CSR_NRING_BASE_LO, 0},
        '{EW_CSR_NRING_BASE_HI, 0},
        '{EW_CSR_NRING_SIZE, 1},
        '{EW_CSR_NRING_HEAD, 0},
        '{EW_CSR_NRING_TAIL, 0},
        '{EW_CSR_HRING_BASE_LO, 0},
        '{EW_CSR_HRING_BASE_HI, 0},
        '{EW_CSR_HRING_SIZE, 1},
        '{EW_CSR_HRING_HEAD, 0},
        '{EW_CSR_HRING_TAIL, 0},
        '{EW_CSR_CRING_BASE_LO, 0},
        '{EW_CSR_CRING_BASE_HI, 0},
        '{EW_CSR_CRING_SIZE, 1},
        '{EW_CSR_CRING_HEAD, 0},
        '{EW_CSR_CRING_TAIL, 0},
        '{EW_CSR_IRQ_STATUS, 0},
        '{EW_CSR_IRQ_ENABLE, 0},
        '{EW_CSR_ERR_CODE, 0},
        '{EW_CSR_ERR_ADDR_LO, 0},
        '{EW_CSR_ERR_ADDR_HI, 0},
        '{EW_CSR_PART_DEFAULT, 64},
        '{EW_CSR_STARVE_LIMIT, 10000},
        '{EW_CSR_STARVE_PAGES, 16},
        '{EW_CSR_STAT_DONE, 0},
        '{EW_CSR_STAT_ERR, 0},
        '{EW_CSR_STAT_SAT, 0},
        '{EW_CSR_STAT_CTRL, 0}
    };
    for (int unsigned a = 32'(EW_CSR_STAT_BASE); a <= EW_CSR_STAT_HIGH_LAT_MAX; a += 4) begin
      regs.push_back('{12'(a), 0});
    end
  endfunction

  // Registers whose value never follows a write
  function void read_only_table(ref reg_t regs[$]);
    reg_t all[$];
    reset_table(all);
    regs = {};
    foreach (all[i]) begin
      if (all[i].addr inside {EW_CSR_ID, EW_CSR_VERSION, EW_CSR_BUILD, EW_CSR_STATUS,
                              EW_CSR_NRING_HEAD, EW_CSR_HRING_HEAD, EW_CSR_CRING_TAIL,
                              EW_CSR_ERR_CODE, EW_CSR_ERR_ADDR_LO, EW_CSR_ERR_ADDR_HI,
                              EW_CSR_STAT_DONE, EW_CSR_STAT_ERR, EW_CSR_STAT_SAT} ||
          all[i].addr >= EW_CSR_STAT_BASE) begin
        regs.push_back(all[i]);
      end
    end
  endfunction

  task check_table(reg_t regs[$], string what);
    foreach (regs[i]) begin
      bit [31:0] data;
      env.csr.read(regs[i].addr, data);
      if (data != regs[i].value) begin
        $fatal(1, "test: %s: %h reads %h, expected %h", what, regs[i].addr, data, regs[i].value);
      end
    end
    $display("test: %s: %0d registers as specified", what, regs.size());
  endtask

  task expect_field(bit [11:0] addr, bit [31:0] value, bit [31:0] mask, string what);
    bit [31:0] data;
    env.csr.read(addr, data);
    if ((data & mask) != (value & mask)) begin
      $fatal(1, "test: %s: %h reads %h, expected %h in %h", what, addr, data, value, mask);
    end
  endtask

  // ===========================================================================
  // First cycle after reset
  // ===========================================================================

  // A read and a write are presented together in the first cycle with rst_ni
  // high, while the engine is still inside its reset synchronizer
  task t_first_cycle();
    bit [31:0] id;
    for (int round = 0; round < 3; round++) begin
      bit [31:0] limit = 32'h0BAD_0000 | 32'(round);
      env.csr.stall_pct = (round == 2) ? CSR_STALL_PCT : 0;
      env.reset_dut(5 + round);
      fork
        env.csr.write(EW_CSR_STARVE_LIMIT, limit);
        env.csr.read(EW_CSR_ID, id);
      join
      if (id != EW_ID_VALUE) $fatal(1, "test: ID read in the first cycle gives %h", id);
      env.csr.expect_reg(EW_CSR_STARVE_LIMIT, limit);
      env.csr.expect_reg(EW_CSR_PART_DEFAULT, 64);

      // The write alone in the first cycle, then the read alone
      env.reset_dut(4);
      env.csr.write(EW_CSR_IRQ_ENABLE, 32'h5);
      env.csr.expect_reg(EW_CSR_IRQ_ENABLE, 32'h5);
      env.reset_dut(4);
      env.csr.read(EW_CSR_VERSION, id);
      if (id != EW_VERSION_VALUE) $fatal(1, "test: VERSION read in the first cycle gives %h", id);
      env.csr.expect_reg(EW_CSR_IRQ_ENABLE, 0);
    end

    // The engine still runs a command afterwards
    env.csr.stall_pct = CSR_STALL_PCT;
    setup();
    run_one(cmd(4, 2, 1, 70));
    env.finish();
  endtask

  // ===========================================================================
  // Reset values, access types, strobes and ring side effects
  // ===========================================================================

  task t_regs();
    reg_t regs[$];
    bit [11:0] unmapped[] = '{
        12'h00C,
        12'h01C,
        12'h034,
        12'h03C,
        12'h054,
        12'h05C,
        12'h074,
        12'h07C,
        12'h088,
        12'h09C,
        12'h0AC,
        12'h0BC,
        12'h0CC,
        12'h0D4,
        12'h0FC,
        12'h194,
        12'h198,
        12'h1FC,
        12'h200,
        12'h800,
        12'hFFC
    };
    bit [11:0] rings[3] = '{EW_CSR_NRING_BASE_LO, EW_CSR_HRING_BASE_LO, EW_CSR_CRING_BASE_LO};
    bit [31:0] data;

    env.csr.stall_pct    = CSR_STALL_PCT;
    env.csr.order_random = 1'b1;

    // Reset values
    reset_table(regs);
    check_table(regs, "reset values");

    // Unmapped addresses read 0 and ignore writes
    foreach (unmapped[i]) env.csr.write(unmapped[i], 32'hFFFF_FFFF);
    foreach (unmapped[i]) env.csr.expect_reg(unmapped[i], 0);
    check_table(regs, "after writes to unmapped addresses");

    // Read-only and write-only registers
    read_only_table(regs);
    foreach (regs[i]) env.csr.write(regs[i].addr, 32'hFFFF_FFFF);
    check_table(regs, "read-only registers after writes of all ones");
    env.csr.write(EW_CSR_RESUME, 32'h6);
    env.csr.expect_reg(EW_CSR_RESUME, 0);
    env.csr.write(EW_CSR_STAT_CTRL, 32'h3);
    env.csr.expect_reg(EW_CSR_STAT_CTRL, 0);
    env.csr.expect_reg(EW_CSR_STATUS, 0);

    // Address bits 1 and 0 are ignored
    for (int unsigned low = 1; low < 4; low++) begin
      env.csr.expect_reg(EW_CSR_ID | 12'(low), EW_ID_VALUE);
      env.csr.expect_reg(EW_CSR_PART_DEFAULT | 12'(low), 64);
    end
    env.csr.write(EW_CSR_STARVE_PAGES | 12'h3, 32'h0000_0123);
    env.csr.expect_reg(EW_CSR_STARVE_PAGES, 32'h0000_0123);

    // Read-write fields
    for (int pass = 0; pass < 4; pass++) begin
      bit [31:0] pattern = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom();
      foreach (rings[r]) begin
        bit [31:0] lo_mask = (r == 2) ? 32'hFFFF_FFE0 : 32'hFFFF_FF80;
        env.csr.write(rings[r], pattern);
        env.csr.write(rings[r] + 4, ~pattern);
        expect_field(rings[r], pattern, lo_mask, "ring base low word");
        expect_field(rings[r] + 4, ~pattern, 32'h0000_FFFF, "ring base high word");
      end
      env.csr.write(EW_CSR_IRQ_ENABLE, pattern);
      expect_field(EW_CSR_IRQ_ENABLE, pattern, 32'h7, "IRQ_ENABLE");
      env.csr.write(EW_CSR_PART_DEFAULT, pattern);
      expect_field(EW_CSR_PART_DEFAULT, pattern, 32'h0000_FFFF, "PART_DEFAULT");
      env.csr.write(EW_CSR_STARVE_LIMIT, pattern);
      expect_field(EW_CSR_STARVE_LIMIT, pattern, 32'hFFFF_FFFF, "STARVE_LIMIT");
      env.csr.write(EW_CSR_STARVE_PAGES, pattern);
      expect_field(EW_CSR_STARVE_PAGES, pattern, 32'h0000_FFFF, "STARVE_PAGES");
    end
    env.csr.write(EW_CSR_IRQ_ENABLE, 0);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 0);
    if (env.csr_vif.irq !== 1'b0) $fatal(1, "test: irq_o high with IRQ_STATUS clear");

    // Byte strobes
    env.csr.write(EW_CSR_STARVE_LIMIT, 32'h1122_3344);
    env.csr.write(EW_CSR_STARVE_LIMIT, 32'hAABB_CCDD, 4'b0101);
    env.csr.expect_reg(EW_CSR_STARVE_LIMIT, 32'h11BB_33DD);
    env.csr.write(EW_CSR_STARVE_LIMIT, 32'h5566_7788, 4'b1010);
    env.csr.expect_reg(EW_CSR_STARVE_LIMIT, 32'h55BB_77DD);
    env.csr.write(EW_CSR_STARVE_LIMIT, 32'h0, 4'b0000);
    env.csr.expect_reg(EW_CSR_STARVE_LIMIT, 32'h55BB_77DD);
    env.csr.write(EW_CSR_PART_DEFAULT, 32'h0000_4000);
    env.csr.write(EW_CSR_PART_DEFAULT, 32'h0000_0077, 4'b0001);
    env.csr.expect_reg(EW_CSR_PART_DEFAULT, 32'h0000_4077);
    env.csr.write(EW_CSR_NRING_BASE_LO, 32'h0000_0000);
    env.csr.write(EW_CSR_NRING_BASE_LO, 32'h1234_5680, 4'b1100);
    env.csr.expect_reg(EW_CSR_NRING_BASE_LO, 32'h1234_0000, 32'hFFFF_FF80);
    env.csr.write(EW_CSR_CTRL, 32'h1, 4'b1110);
    env.csr.expect_reg(EW_CSR_CTRL, 0, 32'h1);
    env.csr.write(EW_CSR_IRQ_ENABLE, 32'h7, 4'b1110);
    env.csr.expect_reg(EW_CSR_IRQ_ENABLE, 0, 32'h7);
    env.csr.write(EW_CSR_IRQ_ENABLE, 32'h7, 4'b0001);
    env.csr.expect_reg(EW_CSR_IRQ_ENABLE, 7, 32'h7);
    env.csr.write(EW_CSR_IRQ_ENABLE, 0);

    // Ring sizes and indices
    foreach (rings[r]) begin
      bit [11:0] size = rings[r] + 12'h8;
      bit [11:0] head = rings[r] + 12'hC;
      bit [11:0] tail = rings[r] + 12'h10;
      bit [11:0] sw_index = (r == 2) ? head : tail;
      bit [11:0] hw_index = (r == 2) ? tail : head;

      // Only the low SIZE bits of an index are kept
      env.csr.write(size, 3);
      env.csr.expect_reg(size, 3, 32'h1F);
      env.csr.write(sw_index, 32'h0000_FFFD);
      env.csr.expect_reg(sw_index, 5);
      env.csr.write(size, 16);
      env.csr.expect_reg(size, 16, 32'h1F);
      env.csr.expect_reg(sw_index, 0);
      env.csr.write(sw_index, 32'h0001_ABCD);
      env.csr.expect_reg(sw_index, 32'h0000_ABCD);

      // A size write sets head and tail to 0
      env.csr.write(size, 4);
      env.csr.expect_reg(sw_index, 0);
      env.csr.expect_reg(hw_index, 0);
      env.csr.write(sw_index, 9);
      env.csr.write(size, 4);
      env.csr.expect_reg(size, 4, 32'h1F);
      env.csr.expect_reg(sw_index, 0);

      // A size outside 1 to 16 is ignored, indices included
      env.csr.write(sw_index, 11);
      foreach (BAD_SIZES[v]) begin
        env.csr.write(size, BAD_SIZES[v]);
        env.csr.expect_reg(size, 4, 32'h1F);
        env.csr.expect_reg(sw_index, 11);
      end
      env.csr.write(size, 4);
    end

    // Base and size writes are ignored while enabled
    env.csr.write(EW_CSR_NRING_BASE_LO, 32'h0000_1000);
    env.csr.write(EW_CSR_CRING_BASE_LO, 32'h0000_2000);
    env.csr.write(EW_CSR_NRING_SIZE, 5);
    env.csr.write(EW_CSR_CRING_SIZE, 5);
    env.csr.write(EW_CSR_CTRL, 1);
    env.csr.expect_reg(EW_CSR_CTRL, 1, 32'h1);
    foreach (rings[r]) begin
      env.csr.read(rings[r], data);
      env.csr.write(rings[r], data ^ 32'hFFFF_FF80);
      env.csr.expect_reg(rings[r], data);
      env.csr.read(rings[r] + 4, data);
      env.csr.write(rings[r] + 4, data ^ 32'h0000_00FF);
      env.csr.expect_reg(rings[r] + 4, data);
      env.csr.read(rings[r] + 8, data);
      env.csr.write(rings[r] + 8, (data == 2) ? 3 : 2);
      env.csr.expect_reg(rings[r] + 8, data);
    end
    env.csr.write(EW_CSR_CRING_HEAD, 3);
    env.csr.expect_reg(EW_CSR_CRING_HEAD, 3);
    env.csr.write(EW_CSR_CTRL, 0);
    env.csr.write(EW_CSR_NRING_SIZE, 6);
    env.csr.expect_reg(EW_CSR_NRING_SIZE, 6, 32'h1F);
    env.csr.expect_reg(EW_CSR_STATUS, 0);

    // The engine still runs commands on rings set up afterwards
    setup();
    run_one(cmd(2, 2, 0, 40));
    run_one(cmd(1, 1, 2, 17));
    env.finish();
  endtask

  // ===========================================================================
  // Writes while busy and the interrupt status
  // ===========================================================================

  task wait_busy(bit busy);
    bit [31:0] status;
    int unsigned polls = 0;
    do begin
      env.csr.read(EW_CSR_STATUS, status);
      if (++polls > 20000) $fatal(1, "test: STATUS.busy never became %0d", busy);
    end while ((status & 32'h1) != 32'(busy));
  endtask

  task t_busy();
    ew_tb_cmd first;
    ew_tb_cmd second;
    reg_t rings[$];
    bit [31:0] data;
    bit [11:0] ring_regs[] = '{
        EW_CSR_NRING_BASE_LO,
        EW_CSR_NRING_BASE_HI,
        EW_CSR_NRING_SIZE,
        EW_CSR_HRING_BASE_LO,
        EW_CSR_HRING_BASE_HI,
        EW_CSR_HRING_SIZE,
        EW_CSR_CRING_BASE_LO,
        EW_CSR_CRING_BASE_HI,
        EW_CSR_CRING_SIZE
    };

    env.csr.stall_pct = CSR_STALL_PCT;
    setup(10, 1'b1, 4, 4, 2);

    // A long command keeps the engine busy
    first = cmd(8, 1, 2, 600);
    env.build(first);
    env.submit(first);
    wait_busy(1'b1);

    // Base and size writes are ignored while busy and enabled
    foreach (ring_regs[i]) begin
      env.csr.read(ring_regs[i], data);
      rings.push_back('{ring_regs[i], data});
    end
    foreach (rings[i]) env.csr.write(rings[i].addr, (rings[i].addr[3:0] == 4'h8) ? 7 : 32'h0);
    check_table(rings, "ring registers after writes while busy and enabled");

    // Clearing enable while busy takes effect, and busy stays set
    env.csr.write(EW_CSR_CTRL, 0);
    env.csr.expect_reg(EW_CSR_CTRL, 0, 32'h1);
    env.csr.expect_reg(EW_CSR_STATUS, 1, 32'h1);
    foreach (rings[i]) env.csr.write(rings[i].addr, (rings[i].addr[3:0] == 4'h8) ? 7 : 32'h0);
    check_table(rings, "ring registers after writes while busy and disabled");

    // Writes that take effect while busy
    env.csr.write(EW_CSR_PART_DEFAULT, 200);
    env.csr.expect_reg(EW_CSR_PART_DEFAULT, 200);
    env.csr.write(EW_CSR_PART_DEFAULT, 64);
    env.csr.write(EW_CSR_STARVE_LIMIT, 1234);
    env.csr.expect_reg(EW_CSR_STARVE_LIMIT, 1234);
    env.csr.write(EW_CSR_STARVE_PAGES, 5);
    env.csr.expect_reg(EW_CSR_STARVE_PAGES, 5);
    env.csr.write(EW_CSR_IRQ_ENABLE, 32'h5);
    env.csr.expect_reg(EW_CSR_IRQ_ENABLE, 32'h5);
    env.csr.write(EW_CSR_IRQ_ENABLE, 32'h7);
    env.csr.write(EW_CSR_STAT_CTRL, 1 << EW_STAT_CTRL_SNAPSHOT);
    env.csr.read(EW_CSR_STAT_BUSY, data);
    if (data == 0) $fatal(1, "test: a snapshot taken while busy shows no busy cycle");

    // Read-only registers ignore writes while busy
    env.csr.write(EW_CSR_ID, 0);
    env.csr.write(EW_CSR_BUILD, 0);
    env.csr.write(EW_CSR_ERR_CODE, 32'hF);
    env.csr.expect_reg(EW_CSR_ID, EW_ID_VALUE);
    env.csr.expect_reg(EW_CSR_BUILD, build_want());
    env.csr.expect_reg(EW_CSR_ERR_CODE, 0);

    // A doorbell while disabled is kept, and the descriptor waits for enable
    second = cmd(2, 1, 1, 50);
    env.build(second);
    env.submit(second);
    env.csr.expect_reg(EW_CSR_NRING_TAIL, env.ntail);
    env.csr.expect_reg(EW_CSR_NRING_HEAD, 1);

    // The running command completes while disabled
    wait_busy(1'b0);
    env.csr.expect_reg(EW_CSR_NRING_HEAD, 1);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 1, 32'h1);
    if (env.csr_vif.irq !== 1'b1) $fatal(1, "test: irq_o low with a record written and enabled");

    // W1C needs a one in bit 0 with strobe 0
    env.csr.write(EW_CSR_IRQ_STATUS, 32'h0);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 1, 32'h1);
    env.csr.write(EW_CSR_IRQ_STATUS, 32'hFFFF_FFFE);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 1, 32'h1);
    env.csr.write(EW_CSR_IRQ_STATUS, 32'h1, 4'b1110);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 1, 32'h1);
    env.csr.write(EW_CSR_IRQ_ENABLE, 32'h6);
    env.wait_cycles(2);
    if (env.csr_vif.irq !== 1'b0) $fatal(1, "test: irq_o high with its status bit disabled");
    env.csr.write(EW_CSR_IRQ_ENABLE, 32'h7);
    env.csr.write(EW_CSR_IRQ_STATUS, 32'h1);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 0);
    env.wait_cycles(2);
    if (env.csr_vif.irq !== 1'b0) $fatal(1, "test: irq_o high after the W1C clear");

    // Idle and disabled, so a base write now takes effect
    env.csr.write(EW_CSR_HRING_BASE_LO, 32'h0000_0F80);
    env.csr.expect_reg(EW_CSR_HRING_BASE_LO, 32'h0000_0F80, 32'hFFFF_FF80);
    env.csr.write(EW_CSR_HRING_BASE_LO, env.hring_base[31:0]);

    // Enable fetches the waiting descriptor
    env.csr.write(EW_CSR_CTRL, 1);
    env.wait_all();
    env.csr.expect_reg(EW_CSR_NRING_HEAD, 2);
    env.finish();
  endtask

  // ===========================================================================
  // Descriptor read error, halt and resume
  // ===========================================================================

  task t_halt();
    ew_tb_cmd c[3];
    env.csr.stall_pct = CSR_STALL_PCT;
    setup(10, 1'b1, 4, 4, 2);
    foreach (c[i]) begin
      c[i] = cmd(2, 1, 1, 40 + 10 * i);
      env.build(c[i]);
    end

    // The second descriptor of the normal ring answers SLVERR once. The model
    // is not told, because the descriptor is read again after the resume.
    env.submit(c[0], 1'b0);
    env.mem.read_errors.push_back('{lo: env.nring_base + 128, hi: env.nring_base + 256,
                                  resp: EW_RESP_SLVERR});
    env.submit(c[1], 1'b0);
    env.submit(c[2], 1'b0);
    env.ring_doorbell();

    // The ring halts at that descriptor
    begin
      bit [31:0] status;
      int unsigned polls = 0;
      do begin
        env.csr.read(EW_CSR_STATUS, status);
        if (++polls > 5000) $fatal(1, "test: the normal ring did not halt");
      end while ((status & 32'h2) == 0);
    end
    env.csr.expect_reg(EW_CSR_NRING_HEAD, 1);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 32'h2, 32'h2);
    env.csr.expect_reg(EW_CSR_ERR_CODE, 32'h0000_0201);
    env.csr.expect_reg(EW_CSR_ERR_ADDR_LO, 32'(env.nring_base + 128));
    env.csr.expect_reg(EW_CSR_ERR_ADDR_HI, 32'((env.nring_base + 128) >> 32));

    // Resume after the error is gone
    env.mem.read_errors.delete();
    env.csr.write(EW_CSR_IRQ_STATUS, 32'h2);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 0, 32'h2);
    env.csr.write(EW_CSR_RESUME, 32'h2);
    env.wait_all();
    env.csr.expect_reg(EW_CSR_STATUS, 0);
    env.csr.expect_reg(EW_CSR_NRING_HEAD, 3);
    env.finish();
  endtask

  // ===========================================================================
  // Statistics
  // ===========================================================================

  function tally_t tally();
    tally_t t;
    t.cycle          = env.now();
    t.class_records  = env.sb.class_records;
    t.status_records = env.sb.status_records;
    t.kv_bursts      = env.sb.kv_bursts;
    foreach (env.rd[i]) t.rd_beats[i] = env.rd[i].beats;
    t.wr_beats    = env.wr.beats;
    t.descriptors = 64'(env.sb.busy_starts.size());
    t.sat_elems   = env.sb.sat_elems;
    return t;
  endfunction

  task snapshot(bit clear, output stats_t stats);
    env.csr.write(EW_CSR_STAT_CTRL,
                  (1 << EW_STAT_CTRL_SNAPSHOT) | (32'(clear) << EW_STAT_CTRL_CLEAR));
    boundary = env.csr.write_taken();
    read_copies(stats);
  endtask

  // A snapshot holds the port handshakes before the later of its AW and W handshakes
  longint unsigned boundary;

  function void compare_ports(string label, stats_t stats, longint unsigned from,
                              longint unsigned to);
    ew_tb_scoreboard sb = env.sb;
    expect_count({label, " STAT_CPL_NORMAL"}, stats[EW_STAT_CPL_NORMAL], sb.count_between(
                 sb.class_cycles[0], from, to));
    expect_count({label, " STAT_CPL_HIGH"}, stats[EW_STAT_CPL_HIGH], sb.count_between(
                 sb.class_cycles[1], from, to));
    expect_count({label, " STAT_ERR_INVALID"}, stats[EW_STAT_ERR_INVALID], sb.count_between(
                 sb.status_cycles[EW_ST_INVALID], from, to));
    expect_count({label, " STAT_ERR_PAGEFAULT"}, stats[EW_STAT_ERR_PAGEFAULT], sb.count_between(
                 sb.status_cycles[EW_ST_PAGEFAULT], from, to));
    expect_count({label, " STAT_ERR_RDERR"}, stats[EW_STAT_ERR_RDERR], sb.count_between(
                 sb.status_cycles[EW_ST_RDERR], from, to));
    expect_count({label, " STAT_ERR_WRERR"}, stats[EW_STAT_ERR_WRERR], sb.count_between(
                 sb.status_cycles[EW_ST_WRERR], from, to));
    foreach (env.rd[i]) begin
      expect_count($sformatf("%s KV bursts on port %0d", label, i), stats[EW_STAT_RD0_KV_BURSTS+i],
                   sb.count_between(sb.kv_cycles[i], from, to));
      expect_count($sformatf("%s read bytes on port %0d", label, i), stats[EW_STAT_RD0_BYTES+i],
                   64 * sb.count_between(env.rd[i].beat_cycles, from, to));
    end
    expect_count({label, " STAT_WR_BYTES"}, stats[EW_STAT_WR_BYTES], 64 * sb.count_between(
                 env.wr.beat_cycles, from, to));
  endfunction

  // The copies are read in a random order to show they do not move
  task read_copies(output stats_t stats);
    int unsigned order[$];
    for (int unsigned i = 0; i < EW_STAT_COUNTERS; i++) order.push_back(i);
    order.shuffle();
    foreach (order[n]) begin
      int unsigned i = order[n];
      bit [11:0] addr = EW_CSR_STAT_BASE + 12'(8 * i);
      bit [31:0] lo;
      bit [31:0] hi;
      if ($urandom_range(1) == 1) begin
        env.csr.read(addr + 4, hi);
        env.csr.read(addr, lo);
      end else begin
        env.csr.read(addr, lo);
        env.csr.read(addr + 4, hi);
      end
      stats[i] = {hi, lo};
    end
    begin
      bit [31:0] worst;
      env.csr.read(EW_CSR_STAT_HIGH_LAT_MAX, worst);
      latency_copy = 64'(worst);
    end
  endtask

  longint unsigned latency_copy;

  function void show(string label, stats_t stats);
    $display("test: %s: normal %0d high %0d invalid %0d fault %0d rderr %0d wrerr %0d", label,
             stats[EW_STAT_CPL_NORMAL], stats[EW_STAT_CPL_HIGH], stats[EW_STAT_ERR_INVALID],
             stats[EW_STAT_ERR_PAGEFAULT], stats[EW_STAT_ERR_RDERR], stats[EW_STAT_ERR_WRERR]);
    $display("test: %s: kv bursts %0d %0d, bytes %0d %0d %0d, busy %0d, stalls %0d %0d %0d", label,
             stats[EW_STAT_RD0_KV_BURSTS], stats[EW_STAT_RD1_KV_BURSTS], stats[EW_STAT_RD0_BYTES],
             stats[EW_STAT_RD1_BYTES], stats[EW_STAT_WR_BYTES], stats[EW_STAT_BUSY],
             stats[EW_STAT_STALL_TRACKER], stats[EW_STAT_STALL_STAGING],
             stats[EW_STAT_STALL_OUTPUT]);
  endfunction

  int unsigned stat_errors;

  function void expect_count(string what, longint unsigned seen, longint unsigned want);
    if (seen != want) begin
      $display("ERROR test: %s is %0d, testbench count %0d", what, seen, want);
      stat_errors++;
    end
  endfunction

  // High commands arriving while a normal command runs suspend it, which the
  // ports show only as a bound. Every suspension takes a high command accepted
  // while a normal command was in flight, and a suspended task resumes unless
  // it was cut at its last page, where either count is accepted. A starvation
  // resume can add a cut, but the traffic here never waits the reset
  // STARVE_LIMIT of 10,000 cycles behind high commands.
  function void check_preempt(stats_t sum, tally_t from, tally_t to);
    int unsigned overlapping = 0;
    foreach (env.sb.finished[i]) begin
      ew_tb_cmd h = env.sb.finished[i];
      if (!h.high || !h.accepted || h.accept_cycle < from.cycle || h.accept_cycle >= to.cycle) begin
        continue;
      end
      foreach (env.sb.finished[k]) begin
        ew_tb_cmd n = env.sb.finished[k];
        if (!n.high && n.accepted && n.accept_cycle < h.accept_cycle &&
            n.record_aw_cycle > h.accept_cycle) begin
          overlapping++;
          break;
        end
      end
    end
    $display(
        "test: STAT_PREEMPT %0d STAT_RESUME %0d, %0d high commands accepted while a normal one ran",
        sum[EW_STAT_PREEMPT], sum[EW_STAT_RESUME], overlapping);
    if (sum[EW_STAT_PREEMPT] > longint'(overlapping)) begin
      $display("ERROR test: STAT_PREEMPT %0d is above %0d", sum[EW_STAT_PREEMPT], overlapping);
      stat_errors++;
    end
    if (sum[EW_STAT_RESUME] > sum[EW_STAT_PREEMPT]) begin
      $display("ERROR test: STAT_RESUME %0d is above STAT_PREEMPT %0d", sum[EW_STAT_RESUME],
               sum[EW_STAT_PREEMPT]);
      stat_errors++;
    end
  endfunction

  // Counters summed over the copies against the testbench over [from, to)
  function void compare(stats_t sum, longint unsigned busy, tally_t from, tally_t to,
                        longint unsigned latency_max, longint unsigned latency_want);
    longint unsigned busy_want = env.sb.busy_cycles(from.cycle, to.cycle);
    longint unsigned slack = BUSY_SLACK * (to.descriptors - from.descriptors);
    expect_count("STAT_CPL_NORMAL", sum[EW_STAT_CPL_NORMAL],
                 to.class_records[0] - from.class_records[0]);
    expect_count("STAT_CPL_HIGH", sum[EW_STAT_CPL_HIGH],
                 to.class_records[1] - from.class_records[1]);
    expect_count("STAT_ERR_INVALID", sum[EW_STAT_ERR_INVALID],
                 to.status_records[EW_ST_INVALID] - from.status_records[EW_ST_INVALID]);
    expect_count("STAT_ERR_PAGEFAULT", sum[EW_STAT_ERR_PAGEFAULT],
                 to.status_records[EW_ST_PAGEFAULT] - from.status_records[EW_ST_PAGEFAULT]);
    expect_count("STAT_ERR_RDERR", sum[EW_STAT_ERR_RDERR],
                 to.status_records[EW_ST_RDERR] - from.status_records[EW_ST_RDERR]);
    expect_count("STAT_ERR_WRERR", sum[EW_STAT_ERR_WRERR],
                 to.status_records[EW_ST_WRERR] - from.status_records[EW_ST_WRERR]);
    check_preempt(sum, from, to);
    expect_count("STAT_RD0_KV_BURSTS", sum[EW_STAT_RD0_KV_BURSTS],
                 to.kv_bursts[0] - from.kv_bursts[0]);
    expect_count("STAT_RD1_KV_BURSTS", sum[EW_STAT_RD1_KV_BURSTS],
                 to.kv_bursts[1] - from.kv_bursts[1]);
    expect_count("STAT_RD0_BYTES", sum[EW_STAT_RD0_BYTES],
                 64 * (to.rd_beats[0] - from.rd_beats[0]));
    expect_count("STAT_RD1_BYTES", sum[EW_STAT_RD1_BYTES],
                 64 * (to.rd_beats[1] - from.rd_beats[1]));
    expect_count("STAT_WR_BYTES", sum[EW_STAT_WR_BYTES], 64 * (to.wr_beats - from.wr_beats));
    expect_count("STAT_SAT_ELEMS", sum[EW_STAT_SAT_ELEMS], to.sat_elems - from.sat_elems);
    expect_count("STAT_HIGH_LAT_MAX", latency_max, latency_want);
    $display("test: STAT_BUSY %0d, testbench %0d over %0d descriptors", busy, busy_want,
             to.descriptors - from.descriptors);
    if (busy + slack < busy_want || busy > busy_want + slack) begin
      $display("ERROR test: STAT_BUSY %0d is not within %0d of %0d", busy, slack, busy_want);
      stat_errors++;
    end
    foreach (sum[i]) begin
      if (i inside {EW_STAT_STALL_TRACKER, EW_STAT_STALL_STAGING, EW_STAT_STALL_OUTPUT} &&
          sum[i] > busy) begin
        $display("ERROR test: stall counter %0d is %0d, above the %0d busy cycles", i, sum[i],
                 busy);
        stat_errors++;
      end
    end
  endfunction

  // Mixed traffic of both classes with every error status
  // Commands 1, 4 and 7 go to the high ring
  task traffic(int unsigned batch);
    ew_tb_cmd c[$];
    for (int i = 0; i < 9; i++) begin
      ew_tb_cmd x = cmd(1 + (i + batch) % 4, 1 + i % 2, (i + batch) % 3, 30 + 37 * i);
      x.high = (i % 3 == 1);
      c.push_back(x);
    end

    // Errors on normal commands, the page fault past the inline pages
    c[3].fault_lpage = 6;
    c[5].append      = 1'b1;
    c[6].append      = 1'b1;
    c[6].fp8         = 1'b1;
    foreach (c[i]) env.build(c[i]);
    err_block(c[2], c[2].k_base, 0, 2, (batch % 2 == 0) ? EW_RESP_SLVERR : EW_RESP_DECERR);
    env.mem.add_write_error(c[0].o_addr, c[0].o_addr + 64, EW_RESP_SLVERR);
    c[8].words[EW_DW_HDR][31:24] = 8'h7E;

    // An invalid high-class descriptor
    c[7].words[EW_DW_SHAPE][3:0] = 4'd0;

    foreach (c[i]) env.submit(c[i], 1'b0, c[i].high);
    env.ring_doorbell(1'b0);
    env.ring_doorbell(1'b1);
  endtask

  task t_stats();
    stats_t                 zero;
    stats_t                 early;
    stats_t                 late;
    stats_t                 again;
    stats_t                 sum;
    tally_t                 start;
    tally_t                 finish_tally;
    longint unsigned        split;
    longint unsigned        lat_before;
    longint unsigned        lat_after;
    longint unsigned        lat_want;
    bit              [31:0] data;

    env.csr.stall_pct = CSR_STALL_PCT;
    setup(25, 1'b1, 4, 4, 3);

    // Idle after a clear, every copy is 0
    snapshot(1'b1, zero);
    env.wait_cycles(300);
    start = tally();
    snapshot(1'b0, zero);
    foreach (zero[i]) expect_count($sformatf("idle counter %0d", i), zero[i], 0);
    expect_count("idle STAT_HIGH_LAT_MAX", latency_copy, 0);

    // Snapshot and clear together in mid-traffic
    traffic(0);
    env.wait_cycles(stim_range(2500, 800));
    snapshot(1'b1, early);
    split = boundary;
    lat_before = latency_copy;
    show("first interval", early);
    traffic(1);
    env.wait_all();
    env.wait_cycles(50);
    finish_tally = tally();
    snapshot(1'b0, late);
    lat_after = latency_copy;
    show("second interval", late);
    foreach (sum[i]) sum[i] = early[i] + late[i];
    $display("test: snapshot and clear at cycle %0d", split);
    compare_ports("first interval", early, start.cycle, split);
    compare_ports("second interval", late, split, finish_tally.cycle);
    lat_want = env.sb.high_latency_max(start.cycle);
    $display("test: high-class first key read latency, worst %0d cycles", lat_want);
    compare(sum, early[EW_STAT_BUSY] + late[EW_STAT_BUSY], start, finish_tally,
            (lat_before > lat_after) ? lat_before : lat_after, lat_want);
    if (early[EW_STAT_CPL_NORMAL] + early[EW_STAT_CPL_HIGH] == 0 ||
        late[EW_STAT_CPL_NORMAL] + late[EW_STAT_CPL_HIGH] == 0) begin
      $display("ERROR test: the clear did not fall between completions");
      stat_errors++;
    end

    // The live 32-bit counters are never cleared
    env.csr.expect_reg(EW_CSR_STAT_DONE, env.sb.records);
    env.csr.expect_reg(EW_CSR_STAT_ERR, env.sb.error_records);
    env.csr.expect_reg(EW_CSR_STAT_SAT, 32'(env.sb.sat_elems));
    expect_count("STAT_DONE against the class counters", 64'(env.sb.records),
                 sum[EW_STAT_CPL_NORMAL] + sum[EW_STAT_CPL_HIGH]);

    // Copies hold still without a snapshot
    run_one(cmd(2, 1, 0, 20));
    read_copies(again);
    foreach (again[i]) expect_count($sformatf("copy %0d without a snapshot", i), again[i], late[i]);

    // A clear alone leaves the copies, and the next snapshot starts from it
    env.csr.write(EW_CSR_STAT_CTRL, 1 << EW_STAT_CTRL_CLEAR);
    read_copies(again);
    foreach (again[i]) expect_count($sformatf("copy %0d after a clear", i), again[i], late[i]);
    start = tally();
    run_one(cmd(3, 1, 1, 45));
    env.wait_cycles(20);
    finish_tally = tally();
    snapshot(1'b0, again);
    show("after a clear", again);
    compare(again, again[EW_STAT_BUSY], start, finish_tally, latency_copy, 0);

    // Saturation needs 2^32 or 2^64 events and cannot be reached in simulation
    env.csr.read(EW_CSR_STAT_HIGH_LAT_MAX + 4, data);
    expect_count("word above STAT_HIGH_LAT_MAX", 64'(data), 0);
    if (stat_errors != 0) $fatal(1, "test: %0d statistics differ from the testbench", stat_errors);
    env.finish();

    // Reset clears the live counters and the copies
    env.reset_dut(6);
    read_copies(again);
    foreach (again[i]) expect_count($sformatf("copy %0d after reset", i), again[i], 0);
    expect_count("STAT_HIGH_LAT_MAX after reset", latency_copy, 0);
    snapshot(1'b0, again);
    foreach (again[i]) expect_count($sformatf("counter %0d after reset", i), again[i], 0);
    env.csr.expect_reg(EW_CSR_STAT_DONE, 0);
    env.csr.expect_reg(EW_CSR_STAT_ERR, 0);
    if (stat_errors != 0) $fatal(1, "test: %0d statistics not cleared by reset", stat_errors);
  endtask

  // ===========================================================================
  // Build options
  // ===========================================================================

  task t_build();
    ew_tb_cmd c[$];
    env.csr.stall_pct = CSR_STALL_PCT;
    env.csr.expect_reg(EW_CSR_BUILD, build_want());
    setup();
    for (int i = 0; i < 6; i++) begin
      ew_tb_cmd x = cmd(2, 2, i % 3, 33 + 20 * i);
      x.fp8    = (i % 3 == 2);
      x.append = (i % 3 != 1);
      c.push_back(x);
      c.push_back(cmd(1, 2, i % 3, 25));
    end
    begin
      ew_tb_cmd tree_cmd = c[1];
      tree_cmd.mask_mode = int'(EW_MASK_TREE);
      tree_cmd.tree      = '{8'h01, 8'h03, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    end
    foreach (c[i]) begin
      env.build(c[i]);
      env.submit(c[i], 1'b0);

      // The model follows BUILD, which offers append or not
      if (c[i].append && (env.build_reg & BUILD_APPEND) == 0 &&
          (c[i].status() != 32'(EW_ST_INVALID) || !c[i].rec[1][6])) begin
        $fatal(1, "test: %s with FP8 %0d append %0d expects status %0d detail %h", c[i].describe(),
               c[i].fp8, c[i].append, c[i].status(), c[i].rec[1]);
      end
      if (c[i].append && (env.build_reg & BUILD_APPEND) != 0 && c[i].status() != 32'(EW_ST_OK)) begin
        $fatal(1, "test: %s with FP8 %0d append %0d expects status %0d detail %h with append built",
               c[i].describe(), c[i].fp8, c[i].append, c[i].status(), c[i].rec[1]);
      end
      if (i % 3 == 2) env.ring_doorbell();
    end
    env.ring_doorbell();
    env.wait_all();
    env.finish();
  endtask

endclass
