typedef struct {
  bit                    write;
  logic [REG_ADDR_W-1:0] addr;
  logic [REG_W-1:0]      wdata;
  int                    number;
} reg_op_t;

// HOST MODEL
// Offers commands in order and holds each until taken, pulses abort, and sends register
// requests one at a time.
class mxu_att_tb_driver;
  mxu_att_tb_cfg cfg;
  mxu_att_tb_cmd cmd_q[$];
  reg_op_t reg_q[$];
  int reg_numbers;
  bit pause;  // no new command offer

  // driven in the next cycle
  bit cmd_valid;
  mxu_att_tb_cmd offer;
  bit abort;
  bit abort_next;
  bit reg_valid;
  reg_op_t reg_offer;

  function new(mxu_att_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void push(mxu_att_tb_cmd c);
    cmd_q.push_back(c);
  endfunction

  function int push_reg(bit write, logic [REG_ADDR_W-1:0] addr, logic [REG_W-1:0] wdata = '0);
    reg_op_t op;
    op.write  = write;
    op.addr   = addr;
    op.wdata  = wdata;
    op.number = reg_numbers++;
    reg_q.push_back(op);
    return op.number;
  endfunction

  function bit quiet();
    return cmd_q.size() == 0 && !cmd_valid && reg_q.size() == 0 && !reg_valid && !abort_next &&
        !abort;
  endfunction

  function void cmd_taken();
    cmd_valid = 1'b0;
    offer     = null;
  endfunction

  function void reg_taken();
    reg_valid = 1'b0;
  endfunction

  function void reset();
    if (cmd_valid) cmd_q.push_front(offer);
    cmd_valid  = 1'b0;
    offer      = null;
    abort      = 1'b0;
    abort_next = 1'b0;
    if (reg_valid) reg_q.push_front(reg_offer);
    reg_valid = 1'b0;
  endfunction

  // Drops every command not yet taken, for a reset that cuts the test's stream
  function void drop_commands();
    foreach (cmd_q[n]) cmd_q[n].cut = 1'b1;
    if (cmd_valid) offer.cut = 1'b1;
    cmd_q.delete();
    cmd_valid = 1'b0;
    offer     = null;
  endfunction

  function void plan();
    abort      = abort_next;
    abort_next = 1'b0;

    // A command is not offered in an abort cycle, where its fate would be unclear.
    if (abort && cmd_valid) begin
      cmd_q.push_front(offer);
      cmd_valid = 1'b0;
      offer     = null;
    end
    if (!cmd_valid && !abort && !pause && cmd_q.size() > 0 &&
        $urandom_range(99, 0) >= cfg.gap_pct) begin
      offer     = cmd_q.pop_front();
      cmd_valid = 1'b1;
    end

    if (!reg_valid && reg_q.size() > 0 && $urandom_range(99, 0) >= cfg.reg_gap_pct) begin
      reg_offer = reg_q.pop_front();
      reg_valid = 1'b1;
    end
  endfunction
endclass
