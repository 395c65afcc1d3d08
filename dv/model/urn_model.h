/* ============================================================================
 * urn_model.h
 * Reference model interface for the testbench
 * ============================================================================
 */

#ifndef URN_MODEL_H
#define URN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Calls
 * ============================================================================
 *
 * The model advances one clock cycle per call of urn_model_cycle() and keeps
 * the same register stages as the datasheet, so its AXI4-Stream beats come out
 * on the same cycles as those of the block when both see the same inputs.
 * Call urn_model_reset() instead of urn_model_cycle() on every cycle with
 * rst_ni low. The two cycles after the last reset call are still reset cycles
 * inside the model (reset synchronizer), and the model ignores their inputs.
 */

void   *urn_model_create(int num_readers);
void    urn_model_free(void *m);
void    urn_model_reset(void *m);
void    urn_model_apb_write(void *m, int addr, int data, int strb);
int     urn_model_apb_read(void *m, int addr, int *data);
void    urn_model_apb_decode(void *m, int addr, int data, int strb);
void    urn_model_cycle(void *m, int64_t rdr0, int64_t rdr1, int64_t rdr2,
                        int valid_mask, int overload_mask, int rd_gate,
                        int servo_gate, int zone, int tready);
int     urn_model_out(void *m, int64_t *tdata, int *tkeep, int *tuser,
                      int *tlast);
int64_t urn_model_probe(void *m, int what);

/* ============================================================================
 * Probe codes
 * ============================================================================
 *
 * Codes with a reader take the reader number in bits 9:8 of what, for example
 * URN_PROBE_OFFSET | (2 << 8) for reader 2.
 */

enum urn_probe_e {
    URN_PROBE_NCO_INSTANTS  = 0,  /* baud instants issued by the NCO since reset */
    URN_PROBE_OFFSET        = 1,  /* reader offset, Q7.12 */
    URN_PROBE_PHASE         = 2,  /* NCO phase register, Q5.22 */
    URN_PROBE_PERIOD        = 3,  /* NCO period in use, Q2.22 */
    URN_PROBE_SEQ_STATE     = 4,  /* sequencer state, urn_seq_state_e */
    URN_PROBE_OUT_BEATS     = 5,  /* AXI4-Stream beats accepted since reset */
    URN_PROBE_FIFO_LEVEL    = 6,  /* output FIFO entries */
    URN_PROBE_SECTORS       = 7,  /* sector starts issued since reset */
    URN_PROBE_STATUS        = 8,  /* sticky status word as the model holds it */
    URN_PROBE_COEF          = 9,  /* live coefficient, reader in 9:8, tap in 7:4 of bits 15:12 */
    URN_PROBE_TARGET        = 10, /* live target tap, tap number in bits 15:12 */
    URN_PROBE_MASK          = 11, /* live reader mask */
    URN_PROBE_DROPPED       = 12, /* beats dropped after an overflow */
    URN_PROBE_OUT_SAMPLES   = 13, /* baud samples accepted on AXI4-Stream since reset */
    URN_PROBE_COMB_SAMPLES  = 14, /* baud samples out of the combiner since reset */
    URN_PROBE_PENDING       = 15, /* expected beats not yet popped */
    URN_PROBE_CYCLES        = 16, /* cycles since reset, reset cycles excluded */
    URN_PROBE_TA            = 17, /* readers with ta_o set at the front-end output */
    URN_PROBE_ANCHOR        = 18, /* tracking anchor in bits 1:0, home in bits 3:2 */
    URN_PROBE_IRQ           = 19, /* irq_o as the block drives it this cycle */
    URN_PROBE_QUAL          = 20, /* quality outputs combined over the readers with a figure:
                                     qualified 2:0, hand-back level 6:4, qual_known 10:8 */
    URN_PROBE_FIGURE        = 21, /* own-track figure Q_r */
    URN_PROBE_WEIGHT        = 22, /* own-track weight W_r */
    URN_PROBE_REFINE        = 23, /* period refinement: late cycles 4:0, candidates 10:8, TA or
                                     mask in the late phasor 14:12, members 18:16, pulse to
                                     timing recovery 20, step taken by it 21 */
    URN_PROBE_REF_PERIOD    = 24, /* period difference of the last step taken, Q2.22 */
    URN_PROBE_REF_PHASE     = 25, /* phase step of the last step taken, Q5.22 */
    URN_PROBE_SLIP          = 26, /* slip check: its sector starts since reset in bits 31:1,
                                     SLIP raised in the current one in bit 0 */
    URN_PROBE_COMB_IN       = 27, /* beat the combiner takes next: n 3:0, sos 4, in_sector 5,
                                     erase 10:8, live mask 14:12 */
    URN_PROBE_COMB_LANES    = 28  /* combiner output beat: lane erase 7:0, lane empty 15:8,
                                     n 19:16, sos 20, in_sector 21 */
};

/* ============================================================================
 * Figures the model cannot follow exactly
 * ============================================================================
 *
 * The block registers an APB transfer on its setup cycle s and decodes it on
 * the decode cycle d = s + 1. urn_model_apb_read() returns the read data and
 * error of a transfer whose decode cycle was the one just stepped, so it is
 * called after the urn_model_cycle() of cycle d. APB reads do not change the
 * model's state. A read of the zone table waits for the prefetch in the block,
 * and the model gives no wait states, only the word, which no commit can change
 * meanwhile.
 *
 * urn_model_apb_decode() is called after urn_model_cycle() of the decode cycle
 * of every write. A CMD write that starts a commit burst takes the table from
 * the prefetch on the 16 cycles after it, and no other write changes anything
 * there. Without this call the prefetch is not held during a burst.
 *
 * urn_model_apb_write() is called before urn_model_cycle() of the cycle on
 * which the write acts, with the address, data and strobes of its setup cycle.
 * That is the completion cycle, with pready_o high and pslverr_o low, or, for a
 * commit burst whose master dropped psel_i or penable_i, the cycle c = d + 17
 * on which it would have completed. An abandoned write of any other kind is
 * never passed. Its effect is visible to the datapath from the next cycle, as
 * in the block.
 *
 */

#ifdef __cplusplus
}
#endif

#endif
