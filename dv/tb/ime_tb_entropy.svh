class ime_entropy;
  virtual ime_ent_if vif;
  ime_scoreboard sb;
  int stall_rate = 20;
  bit stopped;
  bit valid;
  bit [ENT_W-1:0] word;
  longint words_taken;

  function new(virtual ime_ent_if vif, ime_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
  endfunction

  function void step();
    if (!vif.rst_n) begin
      valid = 0;
      vif.valid <= 0;
      return;
    end
    if (valid && vif.ready) begin
      sb.entropy_word(word);
      words_taken++;
      valid = 0;
    end
    if (stopped) valid = 0;
    else if (!valid && !chance(stall_rate)) begin
      valid = 1;
      word = {$urandom, $urandom, $urandom, $urandom};
    end
    vif.valid <= valid;
    vif.data <= valid ? word : {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function void drive_initial();
    vif.valid = 0;
    vif.data = 0;
  endfunction
endclass
