// Top-level testbench

// The scenario, the register writes and every expected value come from the
// prep script's files in the +vec folder. The checker processes keep their
// counters in place, which is intended in this testbench.
/* verilator lint_off BLKSEQ */

module tb_top;
  import dsg_pkg::*;
  import dsg_srv_pkg::*;

  localparam dsg_cfg_t CFG = DSG_BUILD;
  localparam int unsigned LANES = CFG.lanes;
  localparam string TB_NAME = "tb_top";
  localparam string BUILD = (LANES == 8) ? "large" : "small";
  localparam int LOOP_FIELDS = 16;
  localparam int unsigned READERS = CFG.readers;
  localparam int MAX_EXTRA = 4;
  localparam int unsigned RESULT_W = $bits(dsg_srv_result_t);
  // Host clocks from a result's send to srv_valid, and channel clocks of slack
  localparam int SRV_HOST_CLOCKS = 5;
  localparam int SRV_SLACK = 2;

  // Clocks and resets
  logic clk;
  logic rst_n;
  logic host_clk;
  logic host_rst_n;
  int clk_half_ps;
  int host_half_ps;

  // Front end and gates
  logic [PHASE_W-1:0] fe_phase;
  logic [READERS-1:0][GAIN_W-1:0] fe_gain;
  logic [READERS-1:0][POLE_W-1:0] fe_pole;
  logic read_gate;
  logic write_gate;
  logic servo_gate;
  logic fe_start;
  int phase_offset;
  logic fe_playing;
  int fe_word;

  // Write driver
  logic wd_valid;
  logic [LANES-1:0] wd_nrz;
  logic [LANES-1:0][PRECOMP_W-1:0] wd_precomp;

  // Write stream, driven from the host words of the plan's write sectors
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AXIS_W-1:0] s_axis_tdata;
  logic s_axis_tlast;
  logic [AXIS_W-1:0] host_words[$];
  int host_index;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Stream models and interrupt
  logic irq;
  logic sink_stall;
  int unsigned sink_records;
  int unsigned sink_errors;
  int sink_errors_counted;
  logic sink_all_seen;
  logic source_enable;
  logic source_hold;
  int unsigned source_sent;
  int unsigned source_dropped;
  logic source_in_sector;
  logic source_all_sent;
  int unsigned source_errors;
  int unsigned edge_errors;

  // Scenario
  string vec;
  int wave_words;
  int clocks;
  int gate_rise;
  int gate_fall;
  int drain_clocks;
  int check_records;
  int preamble_clock;
  int cycle;
  int acq_limit_bits;
  int errors;
  int compared;
  int beats_seen;
  int loop_fd;
  longint watchdog;
  string list_name;

  // Plays, gates and register scripts of a scenario with several sectors
  int play_clock[$];
  string play_wave[$];
  int play_words[$];
  int play_offset[$];
  int second_clock[$];
  string second_wave[$];
  int second_words[$];
  int second_offset[$];
  int second_noise[$];
  int extra_fields;
  int second_checked;
  int window_rise[$];
  int window_fall[$];
  int script_clock[$];
  int script_end[$];
  string script_path[$];
  logic script_busy;

  // Servo gates, register checks and expected results
  int servo_rise[$];
  int servo_fall[$];
  int check_clock[$];
  int check_end[$];
  string check_path[$];
  logic check_busy;
  int pes_rising;

  // Register scripts that wait for a record count
  int record_count[$];
  string record_path[$];
  int record_next;
  int record_base;
  logic record_busy;

  // Sink stalls, write-stream words offered through a reset, and resets that must cut a packet
  int stall_clock[$];
  int stall_value[$];
  int offer_clock[$];
  logic [AXIS_W-1:0] offer_data[$];
  int cut_clock[$];
  int offers_made;
  int offers_taken = 0;
  logic offer_valid;
  logic [AXIS_W-1:0] offer_word;
  int packet_words;
  logic read_tvalid;
  logic read_tready;
  logic read_tlast;
  logic stream_tvalid;
  logic [AXIS_W-1:0] stream_tdata;
  logic stream_tlast;

  // Resets within a scenario, and the clocks over which no loop field is compared
  int reset_clock[$];
  string reset_domain[$];
  int reset_hold[$];
  int quiet_end[$];
  int srv_send_clock[$];
  logic [RESULT_W-1:0] srv_expected[$];
  int srv_seen;
  logic srv_valid;
  dsg_srv_result_t srv_result;
  dsg_srv_result_t srv_last;
  real pes_last;
  int pes_count;

  // Write sectors: gate windows, expected bits and codes, and what the port wrote
  int write_rise[$];
  int write_fall[$];
  logic exp_bits[$];
  logic [PRECOMP_W-1:0] exp_codes[$];
  logic got_bits[$];
  logic [PRECOMP_W-1:0] got_codes[$];
  int write_bursts;
  logic wd_valid_q;

  // Earliest channel clock of a record's status word
  int earliest_seq[$];
  int earliest_clock[$];

  // Failed checks of the model's own scenario, and the erasures of each captured sector
  int model_failures;
  int sector_index;
  int sector_beats;
  int sector_erased;
  int erased_first;
  int erased_last;
  int unsigned records_timed;
  longint chan_clock;
  longint clock_zero;

  dsg_top_harness #(
      .CFG(CFG),
      .WRITE_SOURCE(1'b0),
      .SINK_SEED(11),
      .SOURCE_SEED(13)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_clk        (host_clk),
      .host_rst_n      (host_rst_n),
      .read_gate       (read_gate),
      .write_gate      (write_gate),
      .servo_gate      (servo_gate),
      .fe_start        (fe_start),
      .phase_offset    (phase_offset),
      .fe_phase        (fe_phase),
      .fe_gain         (fe_gain),
      .fe_pole         (fe_pole),
      .fe_playing      (fe_playing),
      .fe_word         (fe_word),
      .adc_valid       (),
      .adc_sample      (),
      .wd_valid        (wd_valid),
      .wd_nrz          (wd_nrz),
      .wd_precomp      (wd_precomp),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .m_axis_tvalid   (read_tvalid),
      .m_axis_tready   (read_tready),
      .m_axis_tdata    (),
      .m_axis_tlast    (read_tlast),
      .sink_stall      (sink_stall),
      .sink_records    (sink_records),
      .sink_errors     (sink_errors),
      .sink_all_seen   (sink_all_seen),
      .s_axis_tvalid   (),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (),
      .s_axis_tlast    (),
      .drive_tvalid    (stream_tvalid),
      .drive_tdata     (stream_tdata),
      .drive_tlast     (stream_tlast),
      .source_enable   (source_enable),
      .source_hold     (source_hold),
      .source_rst_n    (host_rst_n),
      .source_sent     (source_sent),
      .source_dropped  (source_dropped),
      .source_in_sector(source_in_sector),
      .source_all_sent (source_all_sent),
      .source_errors   (source_errors),
      .irq             (irq),
      .srv_valid       (srv_valid),
      .srv_result      (srv_result),
      .edge_errors     (edge_errors)
  );

  `include "dsg_tb_host.svh"

  // Read the scenario
  task automatic read_meta(input string dir);
    int fd;
    fd = $fopen({dir, "/meta_", BUILD, ".txt"}, "r");
    if (fd == 0) fail({"cannot open ", dir, "/meta_", BUILD, ".txt"});
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            wave_words,
            phase_offset,
            clocks,
            gate_rise,
            gate_fall,
            drain_clocks,
            check_records,
            preamble_clock
        ) != 8)
      fail("bad meta file");
    $fclose(fd);
    $display("tb_top: %s build, %0d clocks compared, gate %0d to %0d, phase offset %0d", BUILD,
             clocks, gate_rise, gate_fall, phase_offset);
  endtask

  // Read the plan, or make the one play and gate of the meta file
  task automatic read_plan(input string dir);
    int fd;
    int count;
    string op;
    string file;
    int clock;
    int words;
    int offset;
    int rise;
    int fall;
    int finish;
    int seq;
    int earliest;
    string domain;
    int hold;
    string codes_file;
    int bits;
    play_clock.delete();
    play_wave.delete();
    play_words.delete();
    play_offset.delete();
    second_clock.delete();
    second_wave.delete();
    second_words.delete();
    second_offset.delete();
    second_noise.delete();
    extra_fields = 0;
    window_rise.delete();
    window_fall.delete();
    script_clock.delete();
    script_end.delete();
    script_path.delete();
    earliest_seq.delete();
    earliest_clock.delete();
    servo_rise.delete();
    servo_fall.delete();
    check_clock.delete();
    check_end.delete();
    check_path.delete();
    record_count.delete();
    record_path.delete();
    stall_clock.delete();
    stall_value.delete();
    offer_clock.delete();
    offer_data.delete();
    cut_clock.delete();
    offers_made = offers_taken;
    sink_stall  = 1'b0;
    reset_clock.delete();
    reset_domain.delete();
    reset_hold.delete();
    quiet_end.delete();
    write_rise.delete();
    write_fall.delete();
    host_words.delete();
    exp_bits.delete();
    exp_codes.delete();
    got_bits.delete();
    got_codes.delete();
    write_bursts = 0;
    pes_rising = 0;
    model_failures = 0;
    fd = $fopen({dir, "/plan_", BUILD, ".txt"}, "r");
    if (fd == 0) begin
      play_clock.push_back(0);
      play_wave.push_back({dir, "/wave_", BUILD, ".hex"});
      play_words.push_back(wave_words);
      play_offset.push_back(phase_offset);
      window_rise.push_back(gate_rise);
      window_fall.push_back(gate_fall);
      return;
    end
    forever begin
      count = $fscanf(fd, "%s", op);
      if (count != 1) break;
      if (op == "P") begin
        if ($fscanf(fd, "%d %s %d %d", clock, file, words, offset) != 4)
          fail("bad P line in the plan");
        play_clock.push_back(clock);
        play_wave.push_back({dir, "/", file});
        play_words.push_back(words);
        play_offset.push_back(offset);
      end else if (op == "Q") begin
        if ($fscanf(fd, "%d %s %d %d %d", clock, file, words, offset, hold) != 5)
          fail("bad Q line in the plan");
        if (READERS < 2) fail("a second reader's play in a one-reader build");
        second_clock.push_back(clock);
        second_wave.push_back({dir, "/", file});
        second_words.push_back(words);
        second_offset.push_back(offset);
        second_noise.push_back(hold);
      end else if (op == "L") begin
        if ($fscanf(fd, "%d", extra_fields) != 1 || extra_fields > MAX_EXTRA)
          fail("bad L line in the plan");
      end else if (op == "G") begin
        if ($fscanf(fd, "%d %d", rise, fall) != 2) fail("bad G line in the plan");
        window_rise.push_back(rise);
        window_fall.push_back(fall);
      end else if (op == "A") begin
        if ($fscanf(fd, "%d %d %s", clock, finish, file) != 3) fail("bad A line in the plan");
        script_clock.push_back(clock);
        script_end.push_back(finish);
        script_path.push_back({dir, "/", file});
      end else if (op == "E") begin
        if ($fscanf(fd, "%d %d", seq, earliest) != 2) fail("bad E line in the plan");
        earliest_seq.push_back(seq);
        earliest_clock.push_back(earliest);
      end else if (op == "V") begin
        if ($fscanf(fd, "%d %d", rise, fall) != 2) fail("bad V line in the plan");
        servo_rise.push_back(rise);
        servo_fall.push_back(fall);
      end else if (op == "B") begin
        if ($fscanf(fd, "%d %d %s", clock, finish, file) != 3) fail("bad B line in the plan");
        check_clock.push_back(clock);
        check_end.push_back(finish);
        check_path.push_back({dir, "/", file});
      end else if (op == "X") begin
        if ($fscanf(fd, "%d %s %d %d", clock, domain, hold, finish) != 4)
          fail("bad X line in the plan");
        if (domain != "chan" && domain != "host") fail({"unknown reset domain ", domain});
        reset_clock.push_back(clock);
        reset_domain.push_back(domain);
        reset_hold.push_back(hold);
        quiet_end.push_back(finish);
      end else if (op == "T") begin
        if ($fscanf(fd, "%d %s", count, file) != 2) fail("bad T line in the plan");
        record_count.push_back(count);
        record_path.push_back({dir, "/", file});
      end else if (op == "K") begin
        if ($fscanf(fd, "%d %d", clock, hold) != 2) fail("bad K line in the plan");
        stall_clock.push_back(clock);
        stall_value.push_back(hold);
      end else if (op == "O") begin
        logic [AXIS_W-1:0] word;
        if ($fscanf(fd, "%d %h", clock, word) != 2) fail("bad O line in the plan");
        offer_clock.push_back(clock);
        offer_data.push_back(word);
      end else if (op == "C") begin
        if ($fscanf(fd, "%d", clock) != 1) fail("bad C line in the plan");
        cut_clock.push_back(clock);
      end else if (op == "S") begin
        if ($fscanf(fd, "%d %d %s %s %d", rise, fall, file, codes_file, bits) != 5)
          fail("bad S line in the plan");
        write_rise.push_back(rise);
        write_fall.push_back(fall);
        read_write_sector({dir, "/", file}, {dir, "/", codes_file}, bits);
      end else if (op == "M") begin
        if ($fscanf(fd, "%d", pes_rising) != 1) fail("bad M line in the plan");
      end else if (op == "F") begin
        if ($fscanf(fd, "%d", model_failures) != 1) fail("bad F line in the plan");
      end else begin
        fail({"unknown plan operation ", op});
      end
    end
    $fclose(fd);
    if (play_clock.size() == 0) fail("plan without a play");
    if (offer_clock.size() != 0 && host_words.size() != 0)
      fail("a plan offers single words beside its write sectors");
    $display("tb_top: plan of %0d plays, %0d gates, %0d register scripts and %0d record bounds",
             play_clock.size(), window_rise.size(), script_clock.size(), earliest_seq.size());
    $display("tb_top: %0d servo gates, %0d register checks and %0d resets", servo_rise.size(),
             check_clock.size(), reset_clock.size());
    if (second_clock.size() != 0 || extra_fields != 0)
      $display(
          "tb_top: %0d plays of the second reader, %0d reader fields a clock",
          second_clock.size(),
          extra_fields
      );
    if (record_count.size() + stall_clock.size() + offer_clock.size() + cut_clock.size() != 0)
      $display(
          "tb_top: %0d scripts after records, %0d sink stalls, %0d offered words, %0d cut packets",
          record_count.size(),
          stall_clock.size(),
          offer_clock.size(),
          cut_clock.size()
      );
    if (write_rise.size() != 0)
      $display(
          "tb_top: %0d write sectors of %0d bits in all, %0d host words",
          write_rise.size(),
          exp_bits.size(),
          host_words.size()
      );
  endtask

  // Read one write sector's host words, then its bits and codes as the port must write them
  task automatic read_write_sector(input string words_path, input string codes_path,
                                   input int bits);
    int fd;
    logic [AXIS_W-1:0] word;
    int bit_value;
    int code;
    fd = $fopen(words_path, "r");
    if (fd == 0) fail({"cannot open ", words_path});
    while ($fscanf(fd, "%h", word) == 1) host_words.push_back(word);
    $fclose(fd);
    if (host_words.size() % int'(HOST_WORDS) != 0) fail({"short sector in ", words_path});
    fd = $fopen(codes_path, "r");
    if (fd == 0) fail({"cannot open ", codes_path});
    for (int i = 0; i < bits; i++) begin
      if ($fscanf(fd, "%d %h", bit_value, code) != 2) fail({"short bit list in ", codes_path});
      exp_bits.push_back(bit_value[0]);
      exp_codes.push_back(PRECOMP_W'(code));
    end
    $fclose(fd);
  endtask

  // Stream the write sectors' host words from the scenario's start, TLAST on each last word
  always @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      s_axis_tvalid <= 1'b0;
      s_axis_tdata  <= '0;
      s_axis_tlast  <= 1'b0;
      host_index    <= 0;
    end else if (!s_axis_tvalid || s_axis_tready) begin
      if (host_index < host_words.size()) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= host_words[host_index];
        s_axis_tlast  <= (host_index % int'(HOST_WORDS)) == int'(HOST_WORDS) - 1;
        host_index    <= host_index + 1;
      end else begin
        s_axis_tvalid <= 1'b0;
        s_axis_tlast  <= 1'b0;
      end
    end
  end

  // Hold an offered word on the write stream until the port takes it, through any reset
  assign offer_valid   = offers_made > offers_taken;
  assign stream_tvalid = s_axis_tvalid || offer_valid;
  assign stream_tdata  = offer_valid ? offer_word : s_axis_tdata;
  assign stream_tlast  = s_axis_tlast && !offer_valid;

  always @(posedge host_clk) begin
    if (host_rst_n && offer_valid && s_axis_tready) offers_taken <= offers_taken + 1;
  end

  // Count the read-stream words of the packet in progress
  always @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) packet_words <= 0;
    else if (read_tvalid && read_tready) packet_words <= read_tlast ? 0 : packet_words + 1;
  end

  // Check both streams in the first host clock after a reset that a word was offered through
  task automatic first_stream_clock(input string domain, input bit packet_open);
    @(posedge host_clk);
    if (!stream_tvalid) begin
      $display("tb_top: no write-stream word offered in the first host clock after the %s reset",
               domain);
      errors++;
    end else if (s_axis_tready) begin
      $display("tb_top: write stream ready in the first host clock after the %s reset", domain);
      errors++;
    end else begin
      $display("tb_top: write-stream word offered in the first host clock after the %s reset",
               domain);
    end
    if (!packet_open && read_tvalid) begin
      $display("tb_top: read stream valid in the first host clock after the %s reset", domain);
      errors++;
    end else if (packet_open) begin
      $display("tb_top: filled packet open after the %s reset, %0d words out", domain,
               packet_words);
    end
  endtask

  // Start the next script that waits for a record count once the sink has taken that many
  task automatic start_record_script();
    if (record_busy || record_next >= record_count.size()) return;
    if (int'(sink_records) - record_base < record_count[record_next]) return;
    if (script_busy || check_busy) return;
    record_busy = 1'b1;
    begin
      automatic string path = record_path[record_next];
      fork
        begin
          run_apb_script(path);
          record_busy = 1'b0;
          $display("tb_top: register script %s done in clock %0d", path, cycle);
        end
      join_none
    end
    record_next++;
  endtask

  // Take every bit and code that the write port drives
  always @(posedge clk) begin
    if (wd_valid && !wd_valid_q) write_bursts++;
    if (wd_valid) begin
      for (int l = 0; l < int'(LANES); l++) begin
        got_bits.push_back(wd_nrz[l]);
        got_codes.push_back(wd_precomp[l]);
      end
    end
    wd_valid_q <= wd_valid;
  end

  // Compare the write port with the write model, bit for bit
  task automatic check_writes(input int index);
    int bit_errors;
    int code_errors;
    if (write_rise.size() == 0 && got_bits.size() == 0) return;
    if (write_bursts != write_rise.size()) begin
      $display("tb_top: scenario %0d: %0d bursts of wd_valid for %0d write sectors", index,
               write_bursts, write_rise.size());
      errors++;
    end
    if (got_bits.size() != exp_bits.size()) begin
      $display("tb_top: scenario %0d: the port wrote %0d bits, expected %0d", index,
               got_bits.size(), exp_bits.size());
      errors++;
    end
    bit_errors  = 0;
    code_errors = 0;
    for (int i = 0; i < exp_bits.size() && i < got_bits.size(); i++) begin
      if (got_bits[i] !== exp_bits[i]) bit_errors++;
      if (got_codes[i] !== exp_codes[i]) code_errors++;
      if ((got_bits[i] !== exp_bits[i] || got_codes[i] !== exp_codes[i]) &&
          bit_errors + code_errors <= 4)
        $display(
            "tb_top: written bit %0d is %0b code %0h, expected %0b code %0h",
            i,
            got_bits[i],
            got_codes[i],
            exp_bits[i],
            exp_codes[i]
        );
    end
    if (bit_errors + code_errors != 0) begin
      $display("tb_top: scenario %0d: %0d wrong bits and %0d wrong codes", index, bit_errors,
               code_errors);
      errors++;
    end else begin
      $display("tb_top: scenario %0d: %0d written bits and codes match the model", index,
               got_bits.size());
    end
  endtask

  // Read the servo results that the model sends, each with its channel clock
  task automatic read_servo(input string dir);
    int fd;
    int clock;
    logic [RESULT_W-1:0] value;
    srv_send_clock.delete();
    srv_expected.delete();
    srv_seen = 0;
    pes_count = 0;
    fd = $fopen({dir, "/servo_", BUILD, ".txt"}, "r");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%d %h", clock, value
    ) == 2) begin
      srv_send_clock.push_back(clock);
      srv_expected.push_back(value);
    end
    $fclose(fd);
    $display("tb_top: %0d servo results expected", srv_expected.size());
  endtask

  // Start a play, a register script or a gate in this clock
  task automatic drive_plan(input int t, output logic masked, output logic quiet);
    logic start;
    logic gate;
    start = 1'b0;
    foreach (play_clock[i]) begin
      if (play_clock[i] == t) begin
        if (fe_playing) fail($sformatf("play %0d starts in clock %0d while one plays", i, t));
        u_harness.g_fe[0].u_fe.load(play_wave[i], play_words[i]);
        phase_offset = play_offset[i];
        start = 1'b1;
      end
    end
    foreach (second_clock[i]) begin
      if (second_clock[i] == t) begin
        if (!start) fail($sformatf("second reader's play %0d in clock %0d without a play", i, t));
        u_harness.g_fe[0].g_second.u_fe.load(second_wave[i], second_words[i]);
        u_harness.g_fe[0].g_second.second_offset = second_offset[i];
        u_harness.g_fe[0].g_second.second_noise  = second_noise[i];
      end
    end
    fe_start <= start;
    gate = 1'b0;
    foreach (window_rise[i]) if (window_rise[i] <= t && t < window_fall[i]) gate = 1'b1;
    read_gate <= gate;
    gate = 1'b0;
    foreach (servo_rise[i]) if (servo_rise[i] <= t && t < servo_fall[i]) gate = 1'b1;
    servo_gate <= gate;
    gate = 1'b0;
    foreach (write_rise[i]) if (write_rise[i] <= t && t < write_fall[i]) gate = 1'b1;
    write_gate <= gate;
    foreach (check_clock[i]) begin
      if (check_clock[i] == t) begin
        automatic string path = check_path[i];
        if (script_busy || record_busy)
          fail($sformatf("register check %s meets a register script", path));
        check_busy = 1'b1;
        fork
          begin
            run_apb_script(path);
            check_busy = 1'b0;
          end
        join_none
      end
      if (check_end[i] == t && check_busy) begin
        $display("tb_top: register check %s still running in clock %0d", check_path[i], t);
        errors++;
      end
    end
    masked = 1'b0;
    foreach (script_clock[i]) begin
      if (script_clock[i] == t) begin
        automatic string path = script_path[i];
        if (check_busy || record_busy)
          fail($sformatf("register script %s meets a register check", path));
        script_busy = 1'b1;
        fork
          begin
            run_apb_script(path);
            script_busy = 1'b0;
            $display("tb_top: register script %s done in clock %0d", path, cycle);
          end
        join_none
      end
      if (script_clock[i] <= t && t < script_end[i]) masked = 1'b1;
      if (script_end[i] == t && script_busy) begin
        $display("tb_top: register script %s still running in clock %0d", script_path[i], t);
        errors++;
      end
    end

    // Stall or release the sink, and offer a write-stream word
    foreach (stall_clock[i]) begin
      if (stall_clock[i] == t) begin
        sink_stall = stall_value[i] != 0;
        $display("tb_top: sink %s in clock %0d", sink_stall ? "stalled" : "released", t);
      end
    end
    foreach (offer_clock[i]) begin
      if (offer_clock[i] == t) begin
        if (offer_valid) fail($sformatf("word offered in clock %0d while another waits", t));
        offer_word = offer_data[i];
        offers_made++;
        $display("tb_top: write-stream word %h offered in clock %0d", offer_data[i], t);
      end
    end

    // Pull a reset for its hold in its own domain's clocks
    quiet = 1'b0;
    foreach (reset_clock[i]) begin
      if (reset_clock[i] == t) begin
        automatic int hold = reset_hold[i];
        if (script_busy || check_busy || record_busy)
          fail($sformatf("reset in clock %0d meets a register script", t));
        foreach (cut_clock[j]) begin
          if (cut_clock[j] == t && packet_words == 0) begin
            $display("tb_top: no packet part-way out on the read stream at the reset");
            errors++;
          end else if (cut_clock[j] == t) begin
            $display("tb_top: packet %0d words out on the read stream at the reset", packet_words);
          end
        end
        $display("tb_top: %s reset for %0d clocks from clock %0d", reset_domain[i], hold, t);
        if (reset_domain[i] == "chan") begin
          rst_n <= 1'b0;
          fork
            begin
              repeat (hold) @(negedge clk);
              rst_n <= 1'b1;
              if (offer_valid) first_stream_clock("channel", packet_words != 0);
            end
          join_none
        end else begin
          host_rst_n <= 1'b0;
          fork
            begin
              repeat (hold) @(negedge host_clk);
              host_rst_n <= 1'b1;
              if (offer_valid) first_stream_clock("host", 1'b0);
            end
          join_none
        end
      end
      if (reset_clock[i] <= t && t < quiet_end[i]) quiet = 1'b1;
    end
  endtask

  // Name a field of the loop file
  function automatic string field_name(input int i);
    string names[LOOP_FIELDS] = '{
        "fe_phase",
        "fe_gain",
        "fe_pole",
        "open",
        "beat",
        "first",
        "last",
        "close",
        "reason",
        "sm2_framed",
        "locked",
        "gate",
        "start",
        "data_field",
        "restore",
        "ref_valid"
    };
    string extra[MAX_EXTRA] = '{"second fe_gain", "second fe_pole", "no_sums", "rd_info"};
    if (i < LOOP_FIELDS) return names[i];
    if (i < LOOP_FIELDS + LANES) return $sformatf("lane %0d", i - LOOP_FIELDS);
    return extra[i-LOOP_FIELDS-LANES];
  endfunction

  // Physical reader of the primary role in the zone last selected
  function automatic int primary_reader();
    if (READERS < 2) return 0;
    return int'(selected_entry[16][31]);
  endfunction

  // In a one-reader zone the secondary's codes are the zone's sec_gain_init and pole_code
  task automatic check_second_codes(input int t);
    int second;
    int gain;
    int pole;
    if (READERS < 2 || selected_zone < 0 || selected_entry[16][30]) return;
    second = 1 - primary_reader();
    gain   = int'(selected_entry[23][23:16]);
    pole   = int'(selected_entry[12][19:16]);
    second_checked++;
    if (int'(fe_gain[second]) != gain || int'(fe_pole[second]) != pole) begin
      errors++;
      if (errors <= 10)
        $display(
            "tb_top: clock %0d: reader %0d codes gain %0d pole %0d, one-reader zone gives %0d %0d",
            t,
            second,
            fe_gain[second],
            fe_pole[second],
            gain,
            pole
        );
    end
  endtask

  // Count the erasure flags that a beat writes into the slot, and report them per sector
  task automatic count_erasures();
    if (u_harness.u_dut.cap_req.first) begin
      sector_beats  = 0;
      sector_erased = 0;
      erased_first  = -1;
      erased_last   = -1;
    end
    for (int l = 0; l < LANES; l++) begin
      if (u_harness.u_dut.cap_sample[l][EQ_W]) begin
        if (erased_first < 0) erased_first = sector_beats * LANES + l;
        erased_last = sector_beats * LANES + l;
        sector_erased++;
      end
    end
    sector_beats++;
    if (u_harness.u_dut.cap_req.last) begin
      $display("tb_top: sector %0d: %0d erased samples in the slot, first %0d, last %0d",
               sector_index, sector_erased, erased_first, erased_last);
      sector_index++;
    end
  endtask

  // Compare one clock against the loop model
  task automatic compare_clock(input int t, input logic masked, input logic quiet);
    int count;
    int expected[LOOP_FIELDS+LANES+MAX_EXTRA];
    int got[LOOP_FIELDS+LANES+MAX_EXTRA];
    int bad;
    int fields;
    int primary;
    fields  = LOOP_FIELDS + LANES + extra_fields;
    primary = primary_reader();
    count   = 0;
    for (int i = 0; i < fields; i++) count += $fscanf(loop_fd, "%d", expected[i]);
    if (count != fields) fail($sformatf("loop file ends at clock %0d", t));
    got[0] = int'(fe_phase);
    got[1] = int'(fe_gain[primary]);
    got[2] = int'(fe_pole[primary]);
    got[3] = int'(u_harness.u_dut.cap_req.open);
    got[4] = int'(u_harness.u_dut.cap_req.beat);
    got[5] = int'(u_harness.u_dut.cap_req.first);
    got[6] = int'(u_harness.u_dut.cap_req.last);
    got[7] = int'(u_harness.u_dut.cap_req.close);
    // Leave the codes alone while a commit lands at a clock of the crossing's choosing
    if (masked) for (int i = 0; i < 3; i++) got[i] = expected[i];
    got[8] = u_harness.u_dut.cap_req.close ? int'(u_harness.u_dut.cap_req.reason) : expected[8];
    got[9] = u_harness.u_dut.cap_req.first ? int'(u_harness.u_dut.cap_req.sm2_framed) : expected[9];
    got[10] = int'(u_harness.u_dut.u_front.loop_ctl.locked);
    got[11] = int'(u_harness.u_dut.u_front.loop_ctl.gate);
    got[12] = int'(u_harness.u_dut.u_front.loop_ctl.start);
    got[13] = int'(u_harness.u_dut.u_front.loop_ctl.data_field);
    got[14] = int'(u_harness.u_dut.u_front.loop_ctl.restore);
    got[15] = int'(u_harness.u_dut.u_front.u_eq.known);
    for (int l = 0; l < LANES; l++) begin
      got[LOOP_FIELDS+l] = u_harness.u_dut.cap_req.beat ? int'(u_harness.u_dut.cap_sample[l])
          : expected[LOOP_FIELDS+l];
    end

    // Take the second reader's codes and the sector's reader status when the plan asks. The
    // loop file gives the status in every beat and close and 0 in every other clock, so both
    // fields are compared in every clock.
    for (int i = 0; i < extra_fields; i++) begin
      automatic int index = LOOP_FIELDS + LANES + i;
      case (i)
        0: got[index] = masked ? expected[index] : int'(fe_gain[READERS-1-primary]);
        1: got[index] = masked ? expected[index] : int'(fe_pole[READERS-1-primary]);
        2: got[index] = int'(u_harness.u_dut.cap_req.no_sums);
        default: got[index] = int'(u_harness.u_dut.cap_req.rd_info);
      endcase
    end
    if (extra_fields == 0 && !masked && !quiet && !script_busy && !check_busy)
      check_second_codes(t);

    // Skip every field from a reset until the set is loaded again
    if (quiet) for (int i = 0; i < fields; i++) got[i] = expected[i];
    bad = 0;
    for (int i = 0; i < fields; i++) if (got[i] != expected[i]) bad = 1;
    if (!quiet && u_harness.u_dut.cap_req.beat) begin
      count_erasures();
      beats_seen++;
    end
    compared++;
    if (bad != 0) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_top: mismatch at clock %0d (got/expected)", t);
        for (int i = 0; i < fields; i++) begin
          if (got[i] != expected[i])
            $display("tb_top:   %s: %0d/%0d", field_name(i), got[i], expected[i]);
        end
      end
    end
  endtask

  // The write driver stays quiet outside the write gate
  always @(posedge clk) begin
    if (rst_n && !write_gate && wd_valid) begin
      $display("tb_top: wd_valid high without a write gate, nrz %0h precomp %0h", wd_nrz,
               wd_precomp);
      errors++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > 64'd2000000) fail("watchdog");
  end

  // Check each status word against the earliest clock that the plan gives it
  always @(posedge clk) begin
    chan_clock++;
    if (clock_zero >= 0 && records_timed < sink_records) begin
      foreach (earliest_seq[i]) begin
        if (earliest_seq[i] == int'(records_timed)) begin
          $display("tb_top: record %0d out in clock %0d, earliest %0d", records_timed,
                   chan_clock - clock_zero, earliest_clock[i]);
          if (chan_clock - clock_zero < longint'(earliest_clock[i])) begin
            $display("tb_top: record %0d left before its sector can have finished", records_timed);
            errors++;
          end
        end
      end
      records_timed++;
    end
  end

  function automatic string show(input dsg_srv_result_t value);
    return $sformatf(
        "status %0d valid %02h sam_pos %0d track %0d wedge %0d bursts %0d %0d %0d %0d amp %0d",
        value.status,
        value.valid,
        value.sam_pos,
        value.track,
        value.wedge,
        value.burst[0],
        value.burst[1],
        value.burst[2],
        value.burst[3],
        value.amp
    );
  endfunction

  // Position error of burst A against burst B
  function automatic real position_error(input dsg_srv_result_t value);
    real a;
    real b;
    a = real'(value.burst[0]);
    b = real'(value.burst[1]);
    return (a + b > 0.0) ? (a - b) / (a + b) : 0.0;
  endfunction

  // Check every presented servo result against the next one the model sends
  always @(posedge host_clk) begin
    if (host_rst_n && clock_zero >= 0 && srv_valid) begin
      automatic longint now = chan_clock - clock_zero;
      automatic int bound = (SRV_HOST_CLOCKS * host_half_ps + clk_half_ps - 1) / clk_half_ps;
      if (srv_seen >= srv_expected.size()) begin
        $display("tb_top: servo result %0d not expected: %s", srv_seen, show(srv_result));
        errors++;
      end else begin
        if (srv_result !== dsg_srv_result_t'(srv_expected[srv_seen])) begin
          $display("tb_top: servo result %0d: %s", srv_seen, show(srv_result));
          $display("tb_top:   expected %s", show(dsg_srv_result_t'(srv_expected[srv_seen])));
          errors++;
        end
        if (now <= longint'(srv_send_clock[srv_seen]) ||
            now > longint'(srv_send_clock[srv_seen] + bound + SRV_SLACK)) begin
          $display("tb_top: servo result %0d presented in clock %0d, sent in clock %0d", srv_seen,
                   now, srv_send_clock[srv_seen]);
          errors++;
        end
        $display("tb_top: servo result %0d in clock %0d: %s", srv_seen, now, show(srv_result));
        if (pes_rising != 0 && srv_result.status == SRV_OK) begin
          automatic real pes = position_error(srv_result);
          $display("tb_top: servo result %0d: track %0d, position error %0.4f", srv_seen,
                   srv_result.track, pes);
          if (pes_count > 0 && pes <= pes_last) begin
            $display("tb_top: position error %0.4f does not rise from %0.4f", pes, pes_last);
            errors++;
          end
          pes_last = pes;
          pes_count++;
        end
      end
      srv_seen++;
      srv_last = srv_result;
    end else if (host_rst_n && clock_zero >= 0 && srv_seen > 0 && srv_result !== srv_last) begin
      $display("tb_top: srv_result changed without srv_valid");
      errors++;
    end
    // A host reset clears srv_result, which then holds 0 until the next result
    if (!host_rst_n) srv_last = '0;
  end

  // Run one scenario from reset
  task automatic run_scenario(input string dir, input int index);
    int lock_clock;
    int first_clock;
    int first_sm2;
    string name;
    name = dir;

    // Reset both domains and the front-end model
    rst_n <= 1'b0;
    host_rst_n <= 1'b0;
    read_gate <= 1'b0;
    servo_gate <= 1'b0;
    write_gate <= 1'b0;
    fe_start <= 1'b0;
    repeat (10) @(posedge host_clk);
    repeat (4) @(posedge clk);

    read_meta(dir);
    read_plan(dir);
    read_servo(dir);
    if (check_records != 0) u_harness.u_sink.load({dir, "/records_", BUILD, ".txt"});
    records_timed = 0;
    clock_zero = -1;
    record_next = 0;
    record_busy = 1'b0;
    loop_fd = $fopen({dir, "/loop_", BUILD, ".txt"}, "r");
    if (loop_fd == 0) fail({"cannot open the loop file in ", dir});

    // Release the host first, then the channel
    host_rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge host_clk);

    // Take the sink's count only after time has passed, because the load above restarts it
    // through a continuous assignment that a simulator may update after this process reads it
    record_base = int'(sink_records);

    // Program the zone and let the set become active
    if (!reader_words_cleared) clear_reader_words();
    second_checked = 0;
    run_apb_script({dir, "/apb_", BUILD, ".txt"});
    repeat (64) @(posedge clk);

    // Start the front end in clock 0 of the model, then drive the gate and compare each clock
    lock_clock  = -1;
    first_clock = -1;
    first_sm2   = 0;
    compared    = 0;
    beats_seen  = 0;
    script_busy = 1'b0;
    check_busy  = 1'b0;
    for (cycle = 0; cycle < clocks; cycle++) begin
      logic masked;
      logic quiet;
      @(negedge clk);
      if (cycle == 0) clock_zero = chan_clock;
      drive_plan(cycle, masked, quiet);
      compare_clock(cycle, masked, quiet);
      start_record_script();
      if (lock_clock < 0 && u_harness.u_dut.u_front.loop_ctl.locked) lock_clock = cycle;
      if (first_clock < 0 && u_harness.u_dut.cap_req.first) begin
        first_clock = cycle;
        first_sm2   = int'(u_harness.u_dut.cap_req.sm2_framed);
      end
      if (cycle % 1000 == 0) begin
        $display(
            "tb_top: clock %0d, word %0d, fe_phase %0d fe_gain %0d %0d, %0d beats, %0d mismatches",
            cycle, fe_word, fe_phase, fe_gain[0], fe_gain[READERS-1], beats_seen, errors);
      end
    end
    @(negedge clk);
    fe_start   <= 1'b0;
    read_gate  <= 1'b0;
    servo_gate <= 1'b0;
    write_gate <= 1'b0;
    $fclose(loop_fd);
    check_writes(index);
    if (script_busy) fail("a register script outlived the scenario");
    if (check_busy) fail("a register check outlived the scenario");
    $display("tb_top: scenario %0d (%s): compared %0d clocks, %0d beats, %0d mismatches so far",
             index, name, compared, beats_seen, errors);
    if (READERS > 1 && extra_fields == 0)
      $display(
          "tb_top: scenario %0d: second reader's codes checked in %0d one-reader clocks",
          index,
          second_checked
      );
    if (model_failures != 0) begin
      $display("tb_top: scenario %0d: %0d checks failed in the model, see the vector log", index,
               model_failures);
      errors += model_failures;
    end

    // Report acquisition from the preamble's first clock at the port
    if (lock_clock < 0) begin
      $display("tb_top: scenario %0d: ACQ no lock", index);
    end else begin
      $display("tb_top: scenario %0d: ACQ lock_bits %0d first_beat_clock %0d sm2_framed %0d",
               index, (lock_clock - preamble_clock) * LANES, first_clock, first_sm2);
    end
    if (acq_limit_bits > 0) begin
      if (lock_clock < 0 || (lock_clock - preamble_clock) * LANES > acq_limit_bits ||
          first_clock < 0 || first_sm2 != 0) begin
        $display("tb_top: scenario %0d misses the acquisition target", index);
        errors++;
      end
    end

    // Wait for the records
    if (check_records != 0) begin
      int waited;
      waited = 0;
      while (!sink_all_seen && waited < drain_clocks) begin
        @(posedge clk);
        start_record_script();
        waited++;
      end
      if (!sink_all_seen) begin
        $display("tb_top: %0d records seen after %0d clocks, more expected", sink_records, waited);
        errors++;
      end
      // Count only this scenario's share of the checker's running error count
      errors += int'(sink_errors) - sink_errors_counted;
      sink_errors_counted = int'(sink_errors);

      // Let the status-word check see the last record
      repeat (2) @(posedge clk);
    end

    // Finish the scripts that wait for a record count
    begin
      int waited;
      waited = 0;
      while ((record_busy || record_next < record_count.size()) && waited < drain_clocks) begin
        @(posedge clk);
        start_record_script();
        waited++;
      end
      if (record_busy || record_next < record_count.size()) begin
        $display("tb_top: scenario %0d: %0d of %0d scripts after records ran", index,
                 record_next - int'(record_busy), record_count.size());
        errors++;
      end
    end

    // Every offered word is taken
    if (offer_valid) begin
      $display("tb_top: scenario %0d: the offered write-stream word was never taken", index);
      errors++;
    end

    // Every servo result the model sends is presented
    if (srv_seen != srv_expected.size()) begin
      $display("tb_top: scenario %0d: %0d servo results presented, %0d expected", index, srv_seen,
               srv_expected.size());
      errors++;
    end
    if (pes_rising != 0 && pes_count < 2) begin
      $display("tb_top: scenario %0d: %0d position errors, too few to rise", index, pes_count);
      errors++;
    end
  endtask

  initial begin
    int fd;
    int count;
    int index;
    string dir;
    errors = 0;
    sector_index = 0;
    cycle = 0;
    watchdog = 0;
    chan_clock = 0;
    clock_zero = -1;
    records_timed = 0;
    // Enter both resets by a falling edge, so that a random start is cleared before the first
    // clock
    rst_n = 1'b1;
    host_rst_n = 1'b1;
    #1ps;
    rst_n = 1'b0;
    host_rst_n = 1'b0;
    read_gate = 1'b0;
    write_gate = 1'b0;
    servo_gate = 1'b0;
    check_busy = 1'b0;
    record_busy = 1'b0;
    offers_made = 0;
    offer_word = '0;
    srv_seen = 0;
    sink_errors_counted = 0;
    wd_valid_q = 1'b0;
    write_bursts = 0;
    fe_start = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    sink_stall = 1'b0;
    source_enable = 1'b0;
    source_hold = 1'b1;
    if (!$value$plusargs("acq_limit_bits=%d", acq_limit_bits)) acq_limit_bits = 0;

    // Run every scenario of the list
    if (!$value$plusargs("vec=%s", vec)) fail("no +vec=<dir>");
    if (!$value$plusargs("scenarios=%s", list_name)) list_name = "scenarios";
    fd = $fopen({vec, "/", list_name, "_", BUILD, ".txt"}, "r");
    if (fd == 0) fail({"cannot open ", vec, "/", list_name, "_", BUILD, ".txt"});
    index = 0;
    forever begin
      count = $fscanf(fd, "%s", dir);
      if (count != 1) break;
      run_scenario({vec, "/", dir}, index);
      index++;
    end
    $fclose(fd);
    if (index == 0) fail("no scenario listed");

    $display("tb_top: write source sent %0d sectors, dropped %0d, in sector %0b, all sent %0b",
             source_sent, source_dropped, source_in_sector, source_all_sent);
    $display("tb_top: irq %0b, front end playing %0b", irq, fe_playing);
    errors += source_errors + edge_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors over %0d scenarios", errors, index);
      $error("tb_top failed");
    end
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
