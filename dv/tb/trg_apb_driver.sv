package trg_apb_pkg;

  // tasks start and end right after a rising edge; pready is looked at on
  // the falling edge, where it is stable
  class trg_apb_driver;
    virtual trg_tb_if vif;
    chandle rng;
    bit     wait_through_reset;

    function new(virtual trg_tb_if vif, chandle rng);
      this.vif = vif;
      this.rng = rng;
    endfunction

    function void idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= 12'(trg_dpi_pkg::trg_rng_u32(rng));
      vif.pwdata  <= trg_dpi_pkg::trg_rng_u32(rng);
      vif.pstrb   <= 4'(trg_dpi_pkg::trg_rng_u32(rng));
      vif.pprot   <= 3'(trg_dpi_pkg::trg_rng_u32(rng));
    endfunction

    task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output bit error, output bit done);
      int waits = 0;
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? data : trg_dpi_pkg::trg_rng_u32(rng);
      vif.pstrb   <= write ? strb : 4'(trg_dpi_pkg::trg_rng_u32(rng));
      vif.pprot   <= 3'(trg_dpi_pkg::trg_rng_u32(rng));
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      done = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (vif.pready === 1'b1) begin
          rdata = vif.prdata;
          error = vif.pslverr;
          done  = 1'b1;
          @(posedge vif.clk);
          break;
        end
        // a transfer caught by the register file reset is abandoned unless asked to wait
        if (vif.presetn !== 1'b1 && !wait_through_reset) begin
          @(posedge vif.clk);
          break;
        end
        @(posedge vif.clk);
        if (++waits > 64) break;
      end
      idle();
    endtask

    task automatic write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hf);
      logic [31:0] rdata;
      bit error;
      bit done;
      transfer(1'b1, addr, data, strb, rdata, error, done);
    endtask

    task automatic read(input logic [11:0] addr, output logic [31:0] data);
      bit error;
      bit done;
      transfer(1'b0, addr, 32'h0, 4'h0, data, error, done);
    endtask
  endclass

endpackage
