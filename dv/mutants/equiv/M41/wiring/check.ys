# The start payloads of the decoder, write-back and encoder interfaces are read only by the unit
# that takes them, at both product sizes. The frontend inlines every module with an interface
# port unless told to keep the hierarchy, and then names each module after its one instance.
# A selection step from a wire (%co1) takes every cell that has it on an input port and every
# wire assigned from it, so a second reader of either kind leaves the last selection of its
# group non-empty. The scheduler drives these nets and reads them back inside its own module,
# which the row's own proof compares.

# Whole product with 8 decoders, its hierarchy kept and every process lowered to cells
design -reset
read_slang -F gold.f --top wk_fec -G NumSiso=8 --best-effort-hierarchy
hierarchy -top wk_fec
proc
select -assert-count 8 wk_siso_array$wk_fec.u_siso_array/t:wk_siso$*

# dec.job, read by u_iter_ctrl alone
select -assert-count 1 wk_fec/w:dec.job
select -assert-count 1 wk_fec/w:dec.job %co1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:dec.job %co1 wk_fec/w:dec.job %d wk_fec/c:u_iter_ctrl %d

# dec.buf_sel, read by u_iter_ctrl alone
select -assert-count 1 wk_fec/w:dec.buf_sel
select -assert-count 1 wk_fec/w:dec.buf_sel %co1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:dec.buf_sel %co1 wk_fec/w:dec.buf_sel %d wk_fec/c:u_iter_ctrl %d

# wb.job, read by u_softbuf alone
select -assert-count 1 wk_fec/w:wb.job
select -assert-count 1 wk_fec/w:wb.job %co1 wk_fec/c:u_softbuf %i
select -assert-none wk_fec/w:wb.job %co1 wk_fec/w:wb.job %d wk_fec/c:u_softbuf %d

# wb.buf_sel, read by u_softbuf alone
select -assert-count 1 wk_fec/w:wb.buf_sel
select -assert-count 1 wk_fec/w:wb.buf_sel %co1 wk_fec/c:u_softbuf %i
select -assert-none wk_fec/w:wb.buf_sel %co1 wk_fec/w:wb.buf_sel %d wk_fec/c:u_softbuf %d

# wb.record, read by u_softbuf alone
select -assert-count 1 wk_fec/w:wb.record
select -assert-count 1 wk_fec/w:wb.record %co1 wk_fec/c:u_softbuf %i
select -assert-none wk_fec/w:wb.record %co1 wk_fec/w:wb.record %d wk_fec/c:u_softbuf %d

# enc.job, read by u_encoder alone
select -assert-count 1 wk_fec/w:enc.job
select -assert-count 1 wk_fec/w:enc.job %co1 wk_fec/c:u_encoder %i
select -assert-none wk_fec/w:enc.job %co1 wk_fec/w:enc.job %d wk_fec/c:u_encoder %d

# wb.job in the soft-buffer manager, read by u_write alone
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.job
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.job %co1 wk_softbuf$wk_fec.u_softbuf/c:u_write %i
select -assert-none wk_softbuf$wk_fec.u_softbuf/w:wb.job %co1 wk_softbuf$wk_fec.u_softbuf/w:wb.job %d wk_softbuf$wk_fec.u_softbuf/c:u_write %d

# wb.buf_sel in the soft-buffer manager, read by u_write alone
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.buf_sel
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.buf_sel %co1 wk_softbuf$wk_fec.u_softbuf/c:u_write %i
select -assert-none wk_softbuf$wk_fec.u_softbuf/w:wb.buf_sel %co1 wk_softbuf$wk_fec.u_softbuf/w:wb.buf_sel %d wk_softbuf$wk_fec.u_softbuf/c:u_write %d

# wb.record in the soft-buffer manager, read by u_write alone
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.record
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.record %co1 wk_softbuf$wk_fec.u_softbuf/c:u_write %i
select -assert-none wk_softbuf$wk_fec.u_softbuf/w:wb.record %co1 wk_softbuf$wk_fec.u_softbuf/w:wb.record %d wk_softbuf$wk_fec.u_softbuf/c:u_write %d

# Whole product with 2 decoders, its hierarchy kept and every process lowered to cells
design -reset
read_slang -F gold.f --top wk_fec -G NumSiso=2 --best-effort-hierarchy
hierarchy -top wk_fec
proc
select -assert-count 2 wk_siso_array$wk_fec.u_siso_array/t:wk_siso$*

# dec.job, read by u_iter_ctrl alone
select -assert-count 1 wk_fec/w:dec.job
select -assert-count 1 wk_fec/w:dec.job %co1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:dec.job %co1 wk_fec/w:dec.job %d wk_fec/c:u_iter_ctrl %d

# dec.buf_sel, read by u_iter_ctrl alone
select -assert-count 1 wk_fec/w:dec.buf_sel
select -assert-count 1 wk_fec/w:dec.buf_sel %co1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:dec.buf_sel %co1 wk_fec/w:dec.buf_sel %d wk_fec/c:u_iter_ctrl %d

# wb.job, read by u_softbuf alone
select -assert-count 1 wk_fec/w:wb.job
select -assert-count 1 wk_fec/w:wb.job %co1 wk_fec/c:u_softbuf %i
select -assert-none wk_fec/w:wb.job %co1 wk_fec/w:wb.job %d wk_fec/c:u_softbuf %d

# wb.buf_sel, read by u_softbuf alone
select -assert-count 1 wk_fec/w:wb.buf_sel
select -assert-count 1 wk_fec/w:wb.buf_sel %co1 wk_fec/c:u_softbuf %i
select -assert-none wk_fec/w:wb.buf_sel %co1 wk_fec/w:wb.buf_sel %d wk_fec/c:u_softbuf %d

# wb.record, read by u_softbuf alone
select -assert-count 1 wk_fec/w:wb.record
select -assert-count 1 wk_fec/w:wb.record %co1 wk_fec/c:u_softbuf %i
select -assert-none wk_fec/w:wb.record %co1 wk_fec/w:wb.record %d wk_fec/c:u_softbuf %d

# enc.job, read by u_encoder alone
select -assert-count 1 wk_fec/w:enc.job
select -assert-count 1 wk_fec/w:enc.job %co1 wk_fec/c:u_encoder %i
select -assert-none wk_fec/w:enc.job %co1 wk_fec/w:enc.job %d wk_fec/c:u_encoder %d

# wb.job in the soft-buffer manager, read by u_write alone
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.job
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.job %co1 wk_softbuf$wk_fec.u_softbuf/c:u_write %i
select -assert-none wk_softbuf$wk_fec.u_softbuf/w:wb.job %co1 wk_softbuf$wk_fec.u_softbuf/w:wb.job %d wk_softbuf$wk_fec.u_softbuf/c:u_write %d

# wb.buf_sel in the soft-buffer manager, read by u_write alone
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.buf_sel
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.buf_sel %co1 wk_softbuf$wk_fec.u_softbuf/c:u_write %i
select -assert-none wk_softbuf$wk_fec.u_softbuf/w:wb.buf_sel %co1 wk_softbuf$wk_fec.u_softbuf/w:wb.buf_sel %d wk_softbuf$wk_fec.u_softbuf/c:u_write %d

# wb.record in the soft-buffer manager, read by u_write alone
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.record
select -assert-count 1 wk_softbuf$wk_fec.u_softbuf/w:wb.record %co1 wk_softbuf$wk_fec.u_softbuf/c:u_write %i
select -assert-none wk_softbuf$wk_fec.u_softbuf/w:wb.record %co1 wk_softbuf$wk_fec.u_softbuf/w:wb.record %d wk_softbuf$wk_fec.u_softbuf/c:u_write %d
