/* Ipatinga-NTB transaction-level reference model and scoreboard, called over DPI-C. */
#ifndef IPN_MODEL_H
#define IPN_MODEL_H

#include <stdint.h>

/* Ports */
#define IPN_PORT_HOST 0
#define IPN_PORT_SECURE 1

/* Return codes of the checking calls */
#define IPN_MODEL_OK 0
#define IPN_MODEL_MISMATCH 1

#ifdef __cplusplus
extern "C" {
#endif

/* Life cycle. cycle is the testbench's clock count; every call carries the cycle in
 * which the event happened, and calls come in nondecreasing cycle order. */
void ipn_model_init(int lut_window_en, int doorbell_en, int read_path_en);
void ipn_model_global_reset(long long cycle);
/* Called once for every cycle in which the port's reset input is low. */
void ipn_model_port_reset(int port, long long cycle);

/* Config shadow of a port, called at start and whenever any field changes. */
void ipn_model_set_cfg(int port, long long cycle, int bus, int device,
                       long long bar0_base, long long bar2_base, long long bar4_base,
                       int mps, int mrrs, int bus_master_en, int msix_en, int msix_mask);

/* Extended Tag Field Enable of a port, called at start and whenever it changes. */
void ipn_model_set_ext_tag(int port, long long cycle, int enable);

/* m_*_tx_ready of a port, low while the port is in reset, called at start and whenever it
 * changes. */
void ipn_model_tx_ready(int port, long long cycle, int ready);

/* Management. Called when the write or read is accepted. The model returns the
 * expected response code (0 OKAY, 2 SLVERR); for reads it also writes the expected
 * data and a mask of the bits that are predictable (0 for an unpredictable bit). */
int ipn_model_axi_write(long long cycle, int addr, int data, int strb);
int ipn_model_axi_read(long long cycle, int addr, int *data, int *mask);

/* The data actually returned by a read, after the comparison, so the model can learn
 * what it could not predict (for example the cycle a commit went live). */
void ipn_model_axi_read_result(long long cycle, int addr, int data);

/* A TLP received on a port. dws holds every DW the TLP carried on the stream (header,
 * payload and digest) in stream order, as the lanes hold them; start_cycle is the cycle
 * of its start beat and cycle that of its end beat. bar_hit is the sideband of the start
 * beat and poison is 1 if the sideband was high on any beat. */
void ipn_model_rx_tlp(int port, long long start_cycle, long long cycle,
                      const uint32_t *dws, int ndw, int bar_hit, int poison);

/* A TLP whose start beat was received on a port and whose end beat had not come when the
 * port's reset began. dw0 is its first header DW. Called in the first reset cycle, before
 * ipn_model_port_reset. */
void ipn_model_rx_cut(int port, long long start_cycle, long long cycle, uint32_t dw0);

/* A TLP left a port's TX stream. start_cycle and cycle are the cycles of its first and
 * last accepted beat; poison is 1 if m_tx_poison was high on any beat. Returns
 * IPN_MODEL_OK or IPN_MODEL_MISMATCH; on a mismatch the model prints what it expected
 * and what it saw. */
int ipn_model_tx_tlp(int port, long long start_cycle, long long cycle,
                     const uint32_t *dws, int ndw, int poison);

/* The start beat of a TLP is on offer on a port's TX stream (valid and sop high, whatever
 * ready does), called in the first cycle of the offer with the first four DWs of the beat. */
void ipn_model_tx_offer(int port, long long cycle, const uint32_t *header);

/* An error request accepted on a port (header as on m_err_header, DW0 first). */
int ipn_model_err_req(int port, long long cycle, int type, const uint32_t *header);

/* Credits released by the bridge in one cycle (called only for nonzero releases). */
void ipn_model_rx_release(int port, long long cycle, int ph, int pd, int nph, int npd);

/* End of test: checks that nothing expected is still outstanding once the bridge has
 * drained, and that the released credits match the received TLPs. Returns the number
 * of errors found. */
int ipn_model_final_check(long long cycle);

/* Total errors counted by the model so far. */
int ipn_model_error_count(void);

/* The bridge has drained: every expected write that has not left and may have been dropped or
 * discarded is taken as dropped or discarded now, so that the counters read next are exact. */
void ipn_model_settle(long long cycle);

/* Added after the first release of this header. Selects which optional units the model
 * expects the design to contain, independent of the build parameters given to
 * ipn_model_init (which only set the BUILD register). Each argument is 1 when the unit is
 * built. Until this is called the model expects none of the three (lookup-table window,
 * doorbells/scratchpads/MSI-X, read path). All three are modelled; the doorbell model is in
 * ipn_model_regs.c. */
void ipn_model_set_features(int lut_window, int doorbell, int read_path);

/* Forwarded reads whose outcome has not yet left the bridge (0 without the read path). */
int ipn_model_open_reads(void);

/* Level of irq, called when it changes. With IRQ_ENABLE 1 and the interrupt low when COMMIT was
 * written, its rise shows the cycle in which the commit went live. */
void ipn_model_irq(long long cycle, int level);

/* Commits seen going live on irq, and the most cycles any of them took after its last
 * affected read had drained (or after the COMMIT write when none had to drain). */
long long ipn_model_commits_live(void);
long long ipn_model_commit_worst(void);

/* A record read from LOG_DATA0..4 (header DW0 to DW3 and the field word), just before it is
 * popped. It must be the next record the model expects of one of its sources, or follow records
 * of that source that LOG_STATUS counts as dropped. The TIME_US word is left to the test. */
int ipn_model_audit_record(long long cycle, const uint32_t *words);

#ifdef __cplusplus
}
#endif

#endif
