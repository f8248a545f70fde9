// Rate recovery to soft-buffer manager: the record stream of a combining load, and the
// read-out of a decoded job, which streams the record back here and writes the soft output
// on its own DMA client. The code of the job sets Ncb and the record's CODE flag.
interface wk_sb_if;
  import wk_pkg::*;

  localparam int WordBytes = 8;
  localparam int WordCountWidth = 4;

  // Record read
  logic rd_start;
  logic [PidWidth-1:0] rd_pid;
  logic [KWidth-1:0] rd_k;
  code_e rd_code;
  logic rd_ndi;
  logic [SeqWidth-1:0] rd_seq;
  logic rd_abort;

  logic hdr_valid;
  logic hdr_ok;

  logic rd_valid;
  logic rd_ready;
  logic [AxiDataWidth-1:0] rd_data;
  logic [BeatCountWidth-1:0] rd_count;

  logic rd_done;
  logic rd_error;
  logic rd_crc_ok;
  logic rd_busy;
  logic rd_pending;
  logic rd_beat;
  logic rd_refused;

  // Write-back read-out
  logic ro_valid;
  logic ro_ready;
  logic ro_buf;
  logic [KWidth-1:0] ro_k;
  code_e ro_code;
  logic ro_abort;

  // Soft output of the read-out
  logic ro_record;
  logic ro_export;
  logic ro_combine;
  logic [EWidth-1:0] ro_e;
  logic [1:0] ro_rv;
  logic [AddrWidth-1:0] ro_in_addr;
  logic [AddrWidth-1:0] ro_soft_addr;
  logic ro_stop;
  logic so_abort;
  logic so_pending;
  logic so_waiting;
  logic so_error;
  logic rb_waiting;
  logic rb_error;
  logic ro_beat;

  logic wb_valid;
  logic wb_ready;
  logic [WordBytes*8-1:0] wb_data;
  logic [WordCountWidth-1:0] wb_count;
  logic wb_last;

  logic ro_done;

  modport rr(
      output rd_start,
      output rd_pid,
      output rd_k,
      output rd_code,
      output rd_ndi,
      output rd_seq,
      output rd_abort,
      input hdr_valid,
      input hdr_ok,
      input rd_valid,
      output rd_ready,
      input rd_data,
      input rd_count,
      input rd_done,
      input rd_error,
      input rd_crc_ok,
      input rd_busy,
      input rd_pending,
      input rd_beat,
      input rd_refused,
      input ro_valid,
      output ro_ready,
      input ro_buf,
      input ro_k,
      input ro_code,
      input ro_abort,
      input ro_record,
      input ro_export,
      input ro_combine,
      input ro_e,
      input ro_rv,
      input ro_in_addr,
      input ro_soft_addr,
      input ro_stop,
      input so_abort,
      output so_pending,
      output so_waiting,
      output so_error,
      output rb_waiting,
      output rb_error,
      output ro_beat,
      output wb_valid,
      input wb_ready,
      output wb_data,
      output wb_count,
      output wb_last,
      output ro_done
  );

  modport sb(
      input rd_start,
      input rd_pid,
      input rd_k,
      input rd_code,
      input rd_ndi,
      input rd_seq,
      input rd_abort,
      output hdr_valid,
      output hdr_ok,
      output rd_valid,
      input rd_ready,
      output rd_data,
      output rd_count,
      output rd_done,
      output rd_error,
      output rd_crc_ok,
      output rd_busy,
      output rd_pending,
      output rd_beat,
      output rd_refused,
      output ro_valid,
      input ro_ready,
      output ro_buf,
      output ro_k,
      output ro_code,
      output ro_abort,
      output ro_record,
      output ro_export,
      output ro_combine,
      output ro_e,
      output ro_rv,
      output ro_in_addr,
      output ro_soft_addr,
      output ro_stop,
      output so_abort,
      input so_pending,
      input so_waiting,
      input so_error,
      input rb_waiting,
      input rb_error,
      input ro_beat,
      input wb_valid,
      output wb_ready,
      input wb_data,
      input wb_count,
      input wb_last,
      input ro_done
  );

  modport monitor(
      input rd_start,
      input rd_abort,
      input hdr_valid,
      input hdr_ok,
      input rd_valid,
      input rd_ready,
      input rd_count,
      input rd_done,
      input rd_error,
      input rd_busy,
      input ro_valid,
      input ro_ready,
      input ro_buf,
      input ro_abort,
      input ro_record,
      input ro_export,
      input ro_stop,
      input so_abort,
      input so_pending,
      input so_error,
      input rb_error,
      input wb_valid,
      input wb_ready,
      input wb_count,
      input wb_last,
      input ro_done
  );
endinterface
