// Reference model imports

// Session
import "DPI-C" function void lmf_model_init(input int build_min, input int seed);
import "DPI-C" function void lmf_model_reset(input longint cycle);
import "DPI-C" function int lmf_model_final(input longint cycle);
import "DPI-C" function int lmf_model_error_count();
import "DPI-C" function int lmf_model_occupancy(input int subch, input int cls);

// Programmable fields, loaded at reset and after each accepted register write
import "DPI-C" function void lmf_model_set_map(
  input int subch_bit, input int rank_bit,
  input int bank_group_bit0, input int bank_group_bit1, input int bank_group_bit2,
  input int bank_bit0, input int bank_bit1,
  input int column_bit0, input int column_bit1, input int column_bit2,
  input int column_bit3, input int column_bit4, input int column_bit5,
  input int row_bits,
  input int bank_group_hash0, input int bank_group_hash1, input int bank_group_hash2,
  input int bank_hash0, input int bank_hash1);
import "DPI-C" function void lmf_model_set_class(
  input int cls, input int reserve, input int alpha_exp);
import "DPI-C" function void lmf_model_set_sched(
  input int write_high, input int write_low, input int min_batch, input int mode_timeout,
  input int bank_gap, input int starve_threshold, input int wait_limit, input int bank_queue_max);
import "DPI-C" function void lmf_model_set_qos(
  input int prescale, input int latency_coh, input int latency_rt, input int latency_be,
  input int latency_wr);
import "DPI-C" function void lmf_model_set_rob_lines(input int port, input int reserve,
                                                      input int cap);
import "DPI-C" function void lmf_model_set_rt_level(input int port, input int level);
import "DPI-C" function void lmf_model_set_refresh_aware(input int aware);
import "DPI-C" function void lmf_model_quiesce(input int quiesce, input longint cycle);

// AXI handshakes, seen at the ports
import "DPI-C" function int lmf_model_ar(
  input int port, input int id, input longint addr, input int len, input int size,
  input int burst, input int lock, input int cache, input int qos, input longint cycle);
import "DPI-C" function int lmf_model_aw(
  input int port, input int id, input longint addr, input int len, input int size,
  input int burst, input int lock, input int cache, input int qos, input longint cycle);
import "DPI-C" function int lmf_model_w(
  input int port, input bit [511:0] data, input bit [63:0] strb, input int last,
  input longint cycle);
import "DPI-C" function int lmf_model_r(
  input int port, input int id, input bit [511:0] data, input int resp, input int last,
  input longint cycle);
import "DPI-C" function int lmf_model_b(
  input int port, input int id, input int resp, input longint cycle);
import "DPI-C" function int lmf_model_w_owed(input int port);
import "DPI-C" function int lmf_model_ar_quiesce_count();

// Event ports
import "DPI-C" function int lmf_model_admit(
  input int subch, input int entry, input int cls, input int source, input longint line,
  input int write, input int merged, input int forwarded, input int target, input int rob_tag,
  input int id, input longint cycle);
import "DPI-C" function int lmf_model_pick(
  input int subch, input int entry, input int tier, input int forwarded, input int mode,
  input longint cycle);

// Back-end interface
import "DPI-C" function int lmf_model_be_cmd(
  input int subch, input int write, input int rank, input int bank_group, input int bank,
  input int row, input int column, input int tag, input int last_to_bank, input int urgent,
  input bit [511:0] data, input bit [63:0] mask, input longint cycle);
import "DPI-C" function int lmf_model_be_ret(
  input int subch, input int tag, input bit [511:0] data, input int error, input longint cycle);
import "DPI-C" function void lmf_model_be_evt(
  input int subch, input int rank, input int bank_group, input int bank, input int row_open,
  input int row, input int busy, input longint cycle);
import "DPI-C" function void lmf_model_refresh(
  input int subch, input int rank, input int busy, input longint cycle);
import "DPI-C" function void lmf_model_set_refresh(
  input int subch, input int set, input int due, input int busy, input longint cycle);
import "DPI-C" function void lmf_model_be_idle(input int subch, input int idle, input longint cycle);
import "DPI-C" function int lmf_model_be_credit(input int subch, input longint cycle);

// Row-hammer tracking
import "DPI-C" function void lmf_model_set_rh(
  input int enable, input int name_enable, input int raaimt, input int raammt,
  input int ref_dec, input int row_min, input longint cycle);
import "DPI-C" function int lmf_model_rh_act(
  input int subch, input int rank, input int bank_group, input int bank, input int row,
  input longint cycle);
import "DPI-C" function int lmf_model_rh_ref(
  input int subch, input int kind, input int rank, input int bank, input longint cycle);
import "DPI-C" function int lmf_model_rh_manage(
  input int subch, input int rank, input int bank, input int row_valid, input bit [143:0] rows,
  input int ready, input longint cycle);
import "DPI-C" function int lmf_model_rh_expect(input int offset, input longint cycle);
import "DPI-C" function int lmf_model_rh_read(input int offset, input int value,
                                              input longint cycle);
import "DPI-C" function void lmf_model_rh_err_clear(input longint cycle);
import "DPI-C" function int lmf_model_rh_idle(input longint cycle);
import "DPI-C" function int lmf_model_rh_raa(input int subch, input int bank);
import "DPI-C" function int lmf_model_rh_pending(input int subch, input int set);

// Coherent port
import "DPI-C" function int lmf_model_coh_req(
  input int op, input int tag, input longint line, input bit [511:0] data,
  input bit [63:0] mask, input longint cycle);
import "DPI-C" function int lmf_model_coh_rsp(
  input int op, input int tag, input bit [511:0] data, input int error, input longint cycle);
import "DPI-C" function int lmf_model_coh_credit(
  input int grant, input int credit_return, input int quiesce, input longint cycle);

// Greedy FR-FCFS row-hit reference
import "DPI-C" function void lmf_frfcfs_clear();
import "DPI-C" function int lmf_frfcfs_push(input int subch, input int bank, input int row);
import "DPI-C" function int lmf_frfcfs_length(input int subch);
import "DPI-C" function int lmf_frfcfs_hits(input int subch, input int queue_size);
import "DPI-C" function int lmf_frfcfs_fcfs_hits(input int subch);
