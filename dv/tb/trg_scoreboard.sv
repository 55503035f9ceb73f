package trg_scoreboard_pkg;
  import trg_dpi_pkg::*;

  typedef struct {
    bit          rst_n;
    bit          presetn;
    bit          psel;
    bit          penable;
    bit          pwrite;
    bit [11:0]   paddr;
    bit [31:0]   pwdata;
    bit [3:0]    pstrb;
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
    bit          in_valid;
    bit          in_sof;
    data_t       in_data;
    int          in_index;
    logic        out_valid;
    logic        out_sof;
    data_t       out_data;
    logic [MAX_LANES-1:0] out_pilot;
    logic        out_lock;
    logic [1:0]  out_slip;
  } edge_t;

  typedef struct {
    bit valid;
    bit sof;
    int index;
  } tag_t;

  class trg_scoreboard;
    int     lanes;
    int     latency;
    string  test;
    int     seed;
    chandle model;
    chandle channel;

    tag_t   pipe[$];
    data_t  data_mask;
    pilot_t pilot_mask;
    bit     last_rst_n = 1'b1;
    bit     last_presetn = 1'b1;
    longint cycle;
    longint words_in;
    longint words_out;
    longint reads;
    longint writes;
    bit     failed;

    // what the model gave for the last read that completed
    bit [31:0] read_expected;

    // optional checks against the transmitted words
    bit     check_pilots;
    data_t  sent_data[int];
    pilot_t sent_pilot[int];
    longint pilot_words;
    longint marks_out;

    function new(int lanes, int latency, string test, int seed, chandle model, chandle channel);
      this.lanes   = lanes;
      this.latency = latency;
      this.test    = test;
      this.seed    = seed;
      this.model   = model;
      this.channel = channel;
      for (int i = 0; i < latency; i++) pipe.push_back('{default: 0});
      for (int i = 0; i < 2 * lanes * 16; i++) data_mask[i] = 1'b1;
      for (int i = 0; i < lanes; i++) pilot_mask[i] = 1'b1;
    endfunction

    function void fail(string msg);
      if (!failed) $display("FAIL %s seed %0d cycle %0d: %s", test, seed, cycle, msg);
      failed = 1'b1;
      $finish;
    endfunction

    static function bit in_map(bit [11:0] addr);
      bit [11:0] a = {addr[11:2], 2'b00};
      return a <= 12'h030 || (a >= 12'h040 && a <= 12'h054) || a == 12'h060 || a == 12'h064;
    endfunction

    static function bit read_only(bit [11:0] addr);
      bit [11:0] a = {addr[11:2], 2'b00};
      return a == 12'h000 || a == 12'h008 || a == 12'h00c || a >= 12'h040;
    endfunction

    function void symbol_case(string what, longint word, data_t expected, data_t got);
      for (int p = 0; p < 2; p++)
        for (int i = 0; i < lanes; i++) begin
          int  base = (p * lanes + i) * 16;
          byte expected_i = expected[base+:8];
          byte expected_q = expected[base+8+:8];
          byte got_i = got[base+:8];
          byte got_q = got[base+8+:8];
          if (expected[base+:16] != got[base+:16])
            fail($sformatf("%s word %0d pol %0d lane %0d expected (%0d,%0d) got (%0d,%0d)", what,
                           word, p, i, expected_i, expected_q, got_i, got_q));
        end
    endfunction

    function void compare_word(const ref edge_t s, input tag_t tag);
      data_t  data;
      pilot_t pilot;
      int     sof;
      int     lock;
      int     slip;
      pilot_t mask = pilot_mask;
      if (!trg_model_pop(model, data, pilot, sof, lock, slip))
        fail($sformatf("output word %0d has no word in the model", words_out));
      if ((s.out_data & data_mask) != (data & data_mask))
        symbol_case("data", words_out, data, s.out_data);
      if ((s.out_pilot & mask) != (pilot & mask))
        fail($sformatf("pilot marks word %0d expected %h got %h", words_out, pilot & mask,
                       s.out_pilot & mask));
      marks_out += $countones(s.out_pilot & mask);
      if (s.out_sof != sof[0] || s.out_lock != lock[0] || s.out_slip != slip[1:0])
        fail($sformatf("flags word %0d expected sof %0d lock %0d slip %0d got %0d %0d %0d",
                       words_out, sof, lock, slip, s.out_sof, s.out_lock, s.out_slip));
      if (s.out_sof != tag.sof)
        fail($sformatf("word %0d: out_sof %0d but the input word %0d had sof %0d", words_out,
                       s.out_sof, tag.index, tag.sof));
      if (channel != null) void'(trg_channel_receive(channel, tag.index, s.out_data));
      if (check_pilots && sent_pilot.exists(tag.index)) check_sent(s, tag);
      sent_data.delete(tag.index);
      sent_pilot.delete(tag.index);
    endfunction

    // pilots of an unimpaired stream come out unchanged at the lanes sent
    function void check_sent(const ref edge_t s, input tag_t tag);
      pilot_t mask = pilot_mask;
      if ((s.out_pilot & mask) != (sent_pilot[tag.index] & mask))
        fail($sformatf("word %0d: pilot marks %h, pilots sent at %h", tag.index, s.out_pilot & mask,
                       sent_pilot[tag.index] & mask));
      for (int p = 0; p < 2; p++)
        for (int i = 0; i < lanes; i++) begin
          int base = (p * lanes + i) * 16;
          if (sent_pilot[tag.index][i] && s.out_data[base+:16] != sent_data[tag.index][base+:16])
            fail($sformatf("word %0d pol %0d lane %0d: pilot sent %h came out %h", tag.index, p, i,
                           sent_data[tag.index][base+:16], s.out_data[base+:16]));
        end
      pilot_words++;
    endfunction

    function void sample(const ref edge_t s);
      tag_t oldest = pipe[latency-1];
      bit   apb_done;
      bit   apb_write;

      // output valid is input valid delayed by the latency, and the word due
      // at the first edge of a datapath reset still leaves
      if ($isunknown(s.out_valid)) fail("out_valid unknown");
      if (!s.rst_n && !last_rst_n) begin
        if (s.out_valid) fail("out_valid high during datapath reset");
      end else if (s.out_valid != oldest.valid) begin
        string where = "";
        if (!s.rst_n) where = " at the first edge of rst_n";
        fail($sformatf("out_valid %0d%s, expected %0d from input word %0d, %0d cycles earlier",
                       s.out_valid, where, oldest.valid, oldest.index, latency));
      end
      if (!s.out_valid) begin
        if (s.out_sof !== 1'b0 || s.out_lock !== 1'b0 || s.out_slip !== 2'b00 ||
            (s.out_pilot & pilot_mask) !== '0)
          fail("output flags set without out_valid");
      end else begin
        compare_word(s, oldest);
        words_out++;
      end

      // register port; pready is presetn of the edge before, so an access
      // ending at the first edge of presetn still completes
      apb_done = s.psel && s.penable && s.pready === 1'b1;
      apb_write = apb_done && s.pwrite;
      if (cycle > 0 && s.pready !== last_presetn) begin
        string access = "";
        if (s.psel && s.penable) access = $sformatf(" in an access to %h", s.paddr);
        fail($sformatf("pready %b%s, expected %b from presetn at the edge before", s.pready, access,
                       last_presetn));
      end
      if (cycle > 0 && !apb_done && s.pslverr !== 1'b0)
        fail($sformatf("pslverr %b outside a completing transfer", s.pslverr));
      if (cycle > 0 && !(s.psel && !s.pwrite) && s.prdata !== 32'h0)
        fail($sformatf("prdata %h without a read selected", s.prdata));
      if (s.psel && !s.pwrite && !apb_done) begin
        bit [31:0] shown = trg_model_read(model, int'(s.paddr));
        if (s.prdata !== shown)
          fail($sformatf("prdata %h before the read of %h completes, expected %h", s.prdata,
                         s.paddr, shown));
      end
      if (apb_done) begin
        bit error = !in_map(s.paddr) || (s.pwrite && read_only(s.paddr));
        if (s.pslverr !== error)
          fail($sformatf("pslverr %0d on %s of %h, expected %0d", s.pslverr,
                         s.pwrite ? "write" : "read", s.paddr, error));
        if (!s.pwrite) begin
          bit [31:0] expected = trg_model_read(model, int'(s.paddr));
          read_expected = expected;
          if (s.prdata !== expected)
            fail($sformatf("read %h expected %h got %h", s.paddr, expected, s.prdata));
          reads++;
        end else begin
          writes++;
        end
      end

      trg_model_edge(model, s.rst_n, s.presetn, s.in_valid, s.in_sof, s.in_data, apb_write,
                     int'(s.paddr), s.pwdata, int'(s.pstrb));

      void'(pipe.pop_back());
      if (!s.rst_n) begin
        foreach (pipe[i]) pipe[i] = '{default: 0};
        pipe.push_front('{default: 0});
      end else begin
        pipe.push_front('{s.in_valid, s.in_sof, s.in_index});
        if (s.in_valid) words_in++;
      end
      last_rst_n = s.rst_n;
      last_presetn = s.presetn;
      cycle++;
    endfunction

    // after the drain nothing may be left in flight or in the model
    function void finish();
      data_t  data;
      pilot_t pilot;
      int     sof;
      int     lock;
      int     slip;
      foreach (pipe[i]) if (pipe[i].valid) fail("words still in flight at the end");
      if (trg_model_pop(model, data, pilot, sof, lock, slip))
        fail($sformatf("the model holds word %0d that the block did not deliver", words_out));
      if (words_out == 0) fail("no output word was checked");
    endfunction
  endclass

endpackage
