// Fields of the correction header, in the layout of release 1.3.
function automatic int hdr_job(logic [63:0] header);
  return int'(header[lbo_pkg::HDR_JOB_LSB+:lbo_pkg::JOB_ID_W]);
endfunction

function automatic int hdr_status(logic [63:0] header);
  return int'(header[lbo_pkg::HDR_STATUS_LSB+:lbo_pkg::HDR_STATUS_W]);
endfunction

function automatic int hdr_bank(logic [63:0] header);
  return int'(header[lbo_pkg::HDR_BANK_LSB]);
endfunction

function automatic int hdr_mem(logic [63:0] header);
  return int'(header[lbo_pkg::HDR_MEM_LSB]);
endfunction

function automatic int hdr_iters(logic [63:0] header);
  return int'(header[lbo_pkg::HDR_ITER_LSB+:lbo_pkg::ITER_W]);
endfunction

function automatic int hdr_rank(logic [63:0] header);
  return int'(header[lbo_pkg::HDR_RANK_LSB+:lbo_pkg::HDR_RANK_W]);
endfunction

function automatic int hdr_scored(logic [63:0] header);
  return int'(header[lbo_pkg::HDR_SCORED_LSB+:lbo_pkg::SCORED_W]);
endfunction

function automatic int hdr_time(logic [63:0] header);
  return int'(header[lbo_pkg::HDR_CAPTURE_LSB+:16]);
endfunction

// Everything but the job, bank and time, for comparing two results
function automatic logic [63:0] hdr_result(logic [63:0] header);
  return header & 64'h0000_FFFF_FFF7_0000;
endfunction
