#ifndef TT_MODEL_H
#define TT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Same type as in svdpi.h, so this header can be used with or without it. */
typedef uint32_t svBitVecVal;

/* BUILD AND RESET */
void tt_model_init(int n_channels, int n_classes, int n_tokens, int align_depth);

/* CYCLES BEFORE CROSSING 0, phase -1 before the locking strobe */
void tt_model_early_cycle(int phase, int busy32);

/* EVENTS OF THE CURRENT PORT CROSSING, IN CYCLE ORDER */
void tt_model_bad_strobe(void);
void tt_model_frame(int channel, long long frame44);
void tt_model_busy(int phase, int busy32);
void tt_model_lumi(int lumi16, int pol4);
void tt_model_response(long long tdata64);
void tt_model_return(int source, int tdata32); /* 0 L1, 1 L2, 2 DAQ, 3 RECLAIM */
void tt_model_record_taken(void);

/* Completed APB accesses, reported after tt_model_busy or tt_model_early_cycle of their cycle.
   A write returns the predicted pslverr. A read returns 1 with the predicted data, 0 when it may
   still show either copy (snapshot, luminosity swap, rate-monitor window end), and 2 when
   pslverr is expected. tt_model_read_care gives the bits of the last read that are compared
   (STATUS busy bits are left out while a copy may still run).
   tt_model_apb_write is the strobe 0xF case of tt_model_apb_write_strobe. A RECLAIM write is
   passed to tt_model_return as source 3 only when its write call predicts no pslverr, because
   it is refused before crossing 1024. */
int tt_model_apb_write(int addr, int data);
int tt_model_apb_write_strobe(int addr, int data, int strobe);
int tt_model_apb_read(int addr, int *data);
int tt_model_read_care(void);

/* Level of irq_o in the current cycle, registered from the previous one. */
int tt_model_irq(void);

void tt_model_end_crossing(void);

/* RESULTS AFTER THE END OF CROSSING Q
   A record transferred in crossing q is popped after tt_model_end_crossing of q, because it may
   have closed in step 7 of that crossing. */
long long tt_model_slot(void);                /* command word of slot q+1 */
int tt_model_record_pop(svBitVecVal *rec128); /* next record in stream order, 0 if none */
int tt_model_free_count(void);                /* free tokens at the end of crossing q */
int tt_model_resp_ahead(void);                /* -1 if no response in q or it will be discarded */

/* COUNTER MOVES
   Adds value modulo 2^48 to a live 48-bit counter, index being the class for the per-class
   kinds. The snapshot copies change at the next snapshot, as they do for counted events. */
#define TT_MODEL_RAW 0
#define TT_MODEL_ACCEPTED 1
#define TT_MODEL_MB_RAW 2
#define TT_MODEL_MB_ACCEPTED 3
#define TT_MODEL_INPUT_COUNT 4
void tt_model_counter_move(int kind, int index, long long value);

/* DIAGNOSTICS */
long long tt_model_crossing(void);   /* crossing number of the events now being reported */
int tt_model_aligned_xid(int crossing); /* A(m) of a recent crossing, -1 when out of reach */
int tt_model_protocol_errors(void);  /* stimulus the block should have prevented */

#ifdef __cplusplus
}
#endif

#endif
