`ifndef LBO_MODEL_DPI_SVH
`define LBO_MODEL_DPI_SVH

import "DPI-C" function void lbo_model_init(input int n_max, input int m_max);
import "DPI-C" function int lbo_model_load_bank(input int bank, input string case_dir);
import "DPI-C" function void lbo_model_set_params(input int bank, input int alpha, input int iters,
                                                 input int lambda);
import "DPI-C" function void lbo_model_set_enable(input int enable);
import "DPI-C" function void lbo_model_set_delay(input int delay);
import "DPI-C" function void lbo_model_set_time(input longint unsigned t);
import "DPI-C" function void lbo_model_set_bank_valid(input int bank, input int valid);
import "DPI-C" function int lbo_model_select_bank(input int bank);
import "DPI-C" function int lbo_model_arm(input longint unsigned boundary,
                                         input longint unsigned now);
import "DPI-C" function int lbo_model_frame(input int job_id, input longint unsigned capture,
                                           input longint unsigned t_header,
                                           input longint unsigned t_last, input int framing_bad,
                                           input bit [255:0] syndrome);
import "DPI-C" function void lbo_model_flush(input longint unsigned t, input int reason);
import "DPI-C" function void lbo_model_time_step(input longint unsigned t_prev,
                                                input longint unsigned t);
import "DPI-C" function int lbo_model_next_release(output int job_id,
                                                  output longint unsigned release_time,
                                                  output int status, output int bank,
                                                  output int iters, output int rank,
                                                  output int scored,
                                                  output bit [4095:0] correction);
import "DPI-C" function int lbo_model_peek_release_time(output longint unsigned release_time);
import "DPI-C" function int lbo_model_next_record(output int reason, output int job_id,
                                                 output longint unsigned t);
import "DPI-C" function void lbo_model_records_at(input longint unsigned t);
import "DPI-C" function int lbo_model_last_reason();
import "DPI-C" function int lbo_model_bp_trace(input int bank, input bit [255:0] syndrome,
                                              input int k, output bit [4095:0] hd,
                                              output bit [40959:0] post);
import "DPI-C" function int lbo_model_cost(input int bank, input bit [4095:0] correction);
import "DPI-C" function void lbo_model_inject(input longint unsigned t, input int unsigned data);
import "DPI-C" function void lbo_model_table_store(input longint unsigned t, input int bank,
                                                  input int offset, input int words);
import "DPI-C" function void lbo_model_mem_clear(input longint unsigned t, input int ue);
import "DPI-C" function void lbo_model_irq_clear(input longint unsigned t, input int bits);
import "DPI-C" function int lbo_model_mem_count(input longint unsigned t, input int ue);
import "DPI-C" function int lbo_model_mem_capture(input longint unsigned t, input int ue,
                                                 output int info, output int addr);
import "DPI-C" function int lbo_model_mem_irq(input longint unsigned t);
import "DPI-C" function int lbo_model_inject_status(input longint unsigned t);
import "DPI-C" function int lbo_model_job_mem(output int adj_void);
import "DPI-C" function int lbo_model_unpredicted();
import "DPI-C" function longint unsigned lbo_model_cstore_write(input int word);
import "DPI-C" function void lbo_model_forget_faults();
import "DPI-C" function void lbo_model_sched_flip(input longint unsigned t, input int bank,
                                                 input int slot, input int chunk,
                                                 input int bit0, input int bit1);
import "DPI-C" function void lbo_model_dense_flip(input longint unsigned t, input int bank,
                                                 input int column, input int chunk,
                                                 input int bit0, input int bit1);
import "DPI-C" function int lbo_model_phases(input longint unsigned t);
import "DPI-C" function void lbo_model_set_params2(input int bank, input int erase,
                                                  input int erase_llr, input int asched);
import "DPI-C" function void lbo_model_set_alpha(input int bank, input bit [255:0] alpha);
import "DPI-C" function void lbo_model_set_erase(input bit [4095:0] erase);
import "DPI-C" function void lbo_model_set_params3(input int bank, input int soft_syn,
                                                  input int osd_e, input int order);
import "DPI-C" function void lbo_model_set_kind(input int soft_syn, input int map);
import "DPI-C" function void lbo_model_set_soft(input bit [2047:0] values);
import "DPI-C" function int lbo_model_job_flips(output bit [255:0] flips);
import "DPI-C" function void lbo_model_trace_flips(output bit [255:0] flips);
import "DPI-C" function int lbo_model_probe(input int bank, input bit [255:0] syndrome,
                                           output int winner_index, output int winner_weight,
                                           output int k_nonpivot, output int candidates,
                                           output int tie);
import "DPI-C" function int lbo_model_set_param3_word(input int bank,
                                                     input longint unsigned word);
import "DPI-C" function int lbo_model_set_param4_word(input int bank,
                                                     input longint unsigned word);
import "DPI-C" function int lbo_model_probe_cluster(input int bank, input bit [255:0] syndrome,
                                                   output int kstar, output int kstar_np,
                                                   output int clusters, output int improved,
                                                   output int combined, output int comb_weight,
                                                   output int cost_delta_cs,
                                                   output int cost_delta_comb,
                                                   output int situations);
import "DPI-C" function int lbo_model_probe_merge(input int group, output int cost_delta,
                                                 output int improved_mask);
import "DPI-C" function int lbo_model_probe_position(input int column);
import "DPI-C" function int lbo_model_set_param5_word(input int bank,
                                                     input longint unsigned word);
import "DPI-C" function void lbo_model_set_start(input int start);
import "DPI-C" function void lbo_model_carry(input int bank, input bit [4095:0] correction,
                                            input bit [255:0] carry_in,
                                            output bit [255:0] carry_out);
import "DPI-C" function int lbo_model_job_window(output int nb, output bit [255:0] syndrome,
                                                output bit [255:0] carry);
import "DPI-C" function int lbo_model_chain();

`endif
