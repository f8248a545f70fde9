// System memory shared by the stream models of the soft-buffer testbench
package tb_sb_pkg;
  byte unsigned mem[longint];

  function automatic byte unsigned mem_read(input longint addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction
endpackage
