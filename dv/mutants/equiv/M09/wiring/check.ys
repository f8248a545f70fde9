# The SISO control that the array part assumes is the one that the iteration-control part
# proves: every control net of the array comes from the iteration control alone, and both
# units take the block's own clock and reset. The frontend keeps the hierarchy only when told.

# Whole product with 8 decoders
design -reset
read_slang -F gold.f --top wk_fec -G NumSiso=8 --best-effort-hierarchy
hierarchy -top wk_fec
proc
select -assert-count 8 wk_siso_array$wk_fec.u_siso_array/t:wk_siso$*

# siso_ctl.job_start, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.job_start
select -assert-count 1 wk_fec/w:siso_ctl.job_start %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.job_start %ci1 wk_fec/w:siso_ctl.job_start %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.job_start %co1 wk_fec/c:u_siso_array %i

# siso_ctl.hi_start, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.hi_start
select -assert-count 1 wk_fec/w:siso_ctl.hi_start %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.hi_start %ci1 wk_fec/w:siso_ctl.hi_start %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.hi_start %co1 wk_fec/c:u_siso_array %i

# siso_ctl.hi_interleaved, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.hi_interleaved
select -assert-count 1 wk_fec/w:siso_ctl.hi_interleaved %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.hi_interleaved %ci1 wk_fec/w:siso_ctl.hi_interleaved %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.hi_interleaved %co1 wk_fec/c:u_siso_array %i

# siso_ctl.code, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.code
select -assert-count 1 wk_fec/w:siso_ctl.code %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.code %ci1 wk_fec/w:siso_ctl.code %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.code %co1 wk_fec/c:u_siso_array %i

# siso_ctl.log_map, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.log_map
select -assert-count 1 wk_fec/w:siso_ctl.log_map %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.log_map %ci1 wk_fec/w:siso_ctl.log_map %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.log_map %co1 wk_fec/c:u_siso_array %i

# siso_ctl.export_soft, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.export_soft
select -assert-count 1 wk_fec/w:siso_ctl.export_soft %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.export_soft %ci1 wk_fec/w:siso_ctl.export_soft %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.export_soft %co1 wk_fec/c:u_siso_array %i

# siso_ctl.hi_iter, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.hi_iter
select -assert-count 1 wk_fec/w:siso_ctl.hi_iter %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.hi_iter %ci1 wk_fec/w:siso_ctl.hi_iter %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.hi_iter %co1 wk_fec/c:u_siso_array %i

# siso_ctl.seg_len, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.seg_len
select -assert-count 1 wk_fec/w:siso_ctl.seg_len %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.seg_len %ci1 wk_fec/w:siso_ctl.seg_len %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.seg_len %co1 wk_fec/c:u_siso_array %i

# siso_ctl.abort, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.abort
select -assert-count 1 wk_fec/w:siso_ctl.abort %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.abort %ci1 wk_fec/w:siso_ctl.abort %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.abort %co1 wk_fec/c:u_siso_array %i

# clk of both units is the block's own
select -assert-count 1 wk_fec/w:clk %co1:+[clk] wk_fec/c:u_iter_ctrl %i
select -assert-count 1 wk_fec/w:clk %co1:+[clk] wk_fec/c:u_siso_array %i

# rst_n of both units is the block's own
select -assert-count 1 wk_fec/w:rst_n %co1:+[rst_n] wk_fec/c:u_iter_ctrl %i
select -assert-count 1 wk_fec/w:rst_n %co1:+[rst_n] wk_fec/c:u_siso_array %i

# Whole product with 2 decoders
design -reset
read_slang -F gold.f --top wk_fec -G NumSiso=2 --best-effort-hierarchy
hierarchy -top wk_fec
proc
select -assert-count 2 wk_siso_array$wk_fec.u_siso_array/t:wk_siso$*

# siso_ctl.job_start, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.job_start
select -assert-count 1 wk_fec/w:siso_ctl.job_start %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.job_start %ci1 wk_fec/w:siso_ctl.job_start %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.job_start %co1 wk_fec/c:u_siso_array %i

# siso_ctl.hi_start, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.hi_start
select -assert-count 1 wk_fec/w:siso_ctl.hi_start %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.hi_start %ci1 wk_fec/w:siso_ctl.hi_start %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.hi_start %co1 wk_fec/c:u_siso_array %i

# siso_ctl.hi_interleaved, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.hi_interleaved
select -assert-count 1 wk_fec/w:siso_ctl.hi_interleaved %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.hi_interleaved %ci1 wk_fec/w:siso_ctl.hi_interleaved %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.hi_interleaved %co1 wk_fec/c:u_siso_array %i

# siso_ctl.code, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.code
select -assert-count 1 wk_fec/w:siso_ctl.code %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.code %ci1 wk_fec/w:siso_ctl.code %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.code %co1 wk_fec/c:u_siso_array %i

# siso_ctl.log_map, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.log_map
select -assert-count 1 wk_fec/w:siso_ctl.log_map %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.log_map %ci1 wk_fec/w:siso_ctl.log_map %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.log_map %co1 wk_fec/c:u_siso_array %i

# siso_ctl.export_soft, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.export_soft
select -assert-count 1 wk_fec/w:siso_ctl.export_soft %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.export_soft %ci1 wk_fec/w:siso_ctl.export_soft %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.export_soft %co1 wk_fec/c:u_siso_array %i

# siso_ctl.hi_iter, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.hi_iter
select -assert-count 1 wk_fec/w:siso_ctl.hi_iter %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.hi_iter %ci1 wk_fec/w:siso_ctl.hi_iter %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.hi_iter %co1 wk_fec/c:u_siso_array %i

# siso_ctl.seg_len, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.seg_len
select -assert-count 1 wk_fec/w:siso_ctl.seg_len %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.seg_len %ci1 wk_fec/w:siso_ctl.seg_len %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.seg_len %co1 wk_fec/c:u_siso_array %i

# siso_ctl.abort, driven by u_iter_ctrl alone and read by u_siso_array
select -assert-count 1 wk_fec/w:siso_ctl.abort
select -assert-count 1 wk_fec/w:siso_ctl.abort %ci1 wk_fec/c:u_iter_ctrl %i
select -assert-none wk_fec/w:siso_ctl.abort %ci1 wk_fec/w:siso_ctl.abort %d wk_fec/c:u_iter_ctrl %d
select -assert-count 1 wk_fec/w:siso_ctl.abort %co1 wk_fec/c:u_siso_array %i

# clk of both units is the block's own
select -assert-count 1 wk_fec/w:clk %co1:+[clk] wk_fec/c:u_iter_ctrl %i
select -assert-count 1 wk_fec/w:clk %co1:+[clk] wk_fec/c:u_siso_array %i

# rst_n of both units is the block's own
select -assert-count 1 wk_fec/w:rst_n %co1:+[rst_n] wk_fec/c:u_iter_ctrl %i
select -assert-count 1 wk_fec/w:rst_n %co1:+[rst_n] wk_fec/c:u_siso_array %i
