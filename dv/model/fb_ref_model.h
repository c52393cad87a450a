#ifndef FB_REF_MODEL_H
#define FB_REF_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* SETUP */
void fbm_init(int agents, int agents_in_build, int verbose);
void fbm_reset(void);
void fbm_set_online(int agent, int online);
void fbm_offline_done(int agent);
void fbm_set_stash_enable(long long mask);

/* ADDRESS MAP */
void fbm_map_range(int range, long long base, long long size, int enable);
void fbm_map_commit(void);
void fbm_map_settle(void);
int fbm_map_remote(long long line);
int fbm_map_refusals(void);
int fbm_map_resend_refusals(void);

/* LINK AND REMOTE HOME */
void fbm_link_enable(int enable);
void fbm_link_gateway(int agent);
int fbm_link_remote(long long line);
void fbm_remote_mem_read(long long line, int beat, svBitVecVal *data);
void fbm_remote_mem_write(long long line, int beat, const svBitVecVal *data, unsigned int strb);
int fbm_remote_check(long long line, const svBitVecVal *data, const char *what, int older);
int fbm_remote_agent(long long line, int state);
int fbm_remote_store(long long line, int word, long long value);
void fbm_remote_read_once(long long line);
void fbm_link_err_allow(long long line);

/* MEMORY IMAGE */
void fbm_mem_read(long long line, int beat, svBitVecVal *data);
void fbm_mem_write(long long line, int beat, const svBitVecVal *data, unsigned int strb);

/* PORT EVENTS */
int fbm_req(int agent, int op, long long line, int txn, int qos, int allow_retry, int atomic_op, int atomic_dword,
            int offset, int stash, int stash_tgt);
int fbm_rsp(int agent, int opcode, int txn, int state, int err, int qos, int slot);
int fbm_grant(int agent, int txn, int state, const svBitVecVal *data, int err, int forwarded);
int fbm_snoop(int agent, int opcode, long long line, int fwd_agent, int fwd_txn, int slot);
int fbm_data_out(int agent, long long line, int kind, const svBitVecVal *data, int be_all);
int fbm_write_data(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be);
int fbm_atomic_data(int agent, int txn, long long operand, long long swap);
int fbm_write_clean_data(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be);
int fbm_atomic_result(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be, int err);

/* STASHES */
int fbm_stash_answer(int agent, int slot, long long line, int accept, int txn);
int fbm_stash_grant(int agent, int txn, int state, const svBitVecVal *data, int err);
int fbm_stash_settle(void);
void fbm_stash_counts(int *offers, int *accepts, int *declines, int *drops, int *grants);

/* AGENT EVENTS */
int fbm_state(int agent, long long line, int state);
int fbm_store(int agent, long long line, int word, long long value);
int fbm_evict(int agent, long long line, int dirty);

/* QUERIES */
int fbm_holders(long long line);

/* RESULTS */
int fbm_final(void);
int fbm_errors(void);
const char *fbm_first_error(void);

#ifdef __cplusplus
}
#endif

#endif
