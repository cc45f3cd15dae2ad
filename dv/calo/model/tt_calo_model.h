#ifndef TT_CALO_MODEL_H
#define TT_CALO_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Same type as in svdpi.h, so this header can be used with or without it. */
typedef uint32_t svBitVecVal;

/* BUILD AND RESET
   Puts the model in the state that rst_ni leaves: phase unlocked, every register at its reset
   value, every table the identity. Called again for every reset. */
void tt_calo_model_init(int n_eta, int align_depth, int ring_depth, int hot_window_log2);

/* CROSSINGS
   Called in the phase-0 cycle of every port crossing from crossing 0 on, before any other event
   of that cycle. Events reported before the first call belong to the cycles before crossing 0
   and carry phase -1. */
void tt_calo_model_begin_crossing(void);

/* Called after the other events of the cycle of the locking strobe, so that STATUS.locked reads
   one from the next cycle on. */
void tt_calo_model_lock(void);

/* EVENTS OF THE CURRENT CYCLE, IN CYCLE ORDER, EACH WITH THE PHASE OF ITS CYCLE */
void tt_calo_model_bad_strobe(int phase);
void tt_calo_model_frame(int phase, int link, const svBitVecVal *frame156);
void tt_calo_model_request(int phase, int tdata32);

/* Completed APB accesses. A write returns 1 when pslverr_o is expected. A read returns 1 with the
   predicted data, 2 when pslverr_o is expected, and 0 when the specification allows two values:
   the data then holds one and tt_calo_model_read_alt() the other. */
int tt_calo_model_apb_write(int phase, int addr, int data, int strobe);
int tt_calo_model_apb_read(int phase, int addr, int *data);
int tt_calo_model_read_alt(void);

/* A record beat transferred in this cycle. Returns 1 and the expected beat and tlast when a beat
   is due, 0 when no beat is due (an error of the block). */
int tt_calo_model_record_beat(int phase, svBitVecVal *beat256, int *last);

/* EXPECTED OUTPUTS
   tt_calo_model_frames, called in the phase-0 cycle after tt_calo_model_begin_crossing, returns 1
   and the eight 44-bit frames (frame w in bits 44w+43 to 44w) when frames are sent in this
   cycle. tt_calo_model_tready and tt_calo_model_irq give the levels of s_axis_req_tready_o and
   irq_o in the current cycle, called after every event of the cycle. */
int tt_calo_model_frames(svBitVecVal *frames352);
int tt_calo_model_tready(int phase);
int tt_calo_model_irq(int phase);

/* DIAGNOSTICS */
long long tt_calo_model_crossing(void);          /* current port crossing, -1 before crossing 0 */
int tt_calo_model_evt_addr(long long crossing);  /* E of a recent crossing, -1 when out of reach */
int tt_calo_model_aligned_xid(long long crossing); /* A(m) of a recent crossing, -1 when out of reach */
int tt_calo_model_table(int tower, int raw);     /* table entry now in force */

#ifdef __cplusplus
}
#endif

#endif
