# Readers of the read page register and of the read data in the whole block
read_slang -F gold.f --top wk_fec

# Both nets exist under these names
select -assert-count 1 w:u_regs_queues.rd_page_q
select -assert-count 1 w:u_regs_queues.rd_data
select -assert-count 1 w:u_regs_queues.u_axil_slave.r_data %ci1 t:$dff %i

# The read data reaches one flop, the slave's read data register, and no port
select -set data w:u_regs_queues.rd_data %co*:-$dff
select -assert-none @data x:* %i
select -assert-count 1 @data %co1 c:* %i t:$mux t:$bmux t:$buf %u %u %d
select -assert-count 1 @data %co1 c:* %i w:u_regs_queues.u_axil_slave.r_data %ci1 %i

# The page register reaches that register and its own hold path, and no port
select -set page w:u_regs_queues.rd_page_q %co*:-$dff
select -assert-none @page x:* %i
select -assert-count 2 @page %co1 c:* %i t:$mux t:$bmux t:$buf %u %u %d
select -assert-count 1 @page %co1 c:* %i w:u_regs_queues.u_axil_slave.r_data %ci1 %i
select -assert-count 1 @page %co1 c:* %i w:u_regs_queues.rd_page_q %ci1 %i
