#ifndef TBR_MODEL_H
#define TBR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct tbr_model tbr_model;

/* LIFE CYCLE */
tbr_model *tbr_model_new(int small);
void tbr_model_free(tbr_model *m);
void tbr_model_reset(tbr_model *m);

/* APB4, one completed access per call, returns PSLVERR */
int tbr_model_apb_write(tbr_model *m, uint32_t addr, uint32_t data, uint32_t strb);
int tbr_model_apb_read(tbr_model *m, uint32_t addr, uint32_t *rdata);

/* INPUT STREAM, one accepted beat per call */
void tbr_model_in_beat(tbr_model *m, const uint32_t tdata[8], int tlast, int tuser);

/* End of a clock cycle. Three rules of one cycle depend on it: an ABORT write
 * drops a header of its carrier accepted in that cycle, a counter or
 * IRQ_STATUS clear keeps that cycle's events, and a push sees the queue
 * before that cycle's pops. Without the call a cycle ends after an APB access
 * other than an ABORT write, or before a second beat. */
void tbr_model_clock(tbr_model *m);

/* OUTPUT STREAM, per carrier in order */
int tbr_model_out_pending(tbr_model *m, int carrier);
int tbr_model_out_pop(tbr_model *m, int carrier, uint32_t tdata[8], uint32_t *tkeep,
                      int *tlast, uint32_t *tuser);
int tbr_model_irq(const tbr_model *m);
int tbr_model_re_flags(tbr_model *m, int carrier, int index, int *sat, int *rank_first,
                       int *cap_hit, int *last_byte_beat);

/* OUTPUT SEQUENCE AND ABORT
 *
 * Each carrier's sequence holds the beats of every RE the model has output,
 * with TUSER packed as on o_m_tuser. A beat is output as soon as it is
 * complete, so a partial beat waits for the last RE of its symbol.
 *
 * An abort of carrier c drops c's partial beat and appends one marker to c's
 * sequence: TKEEP 0, TDATA 0, TLAST 1 and TUSER[22] set, with the symbol of
 * the model's open packet (0 if none) in TUSER[3:0]. The hardware output of c
 * up to its abort is a prefix of the beats ahead of the marker. If that prefix
 * ends inside a symbol the hardware closes it with its own abort beat, whose
 * symbol is that of the last beat compared. The testbench then pops the
 * model's beats up to and including the marker. Beats behind the marker
 * belong to jobs that started after the abort and compare normally.
 *
 * tbr_model_re_flags gives the output REs of a carrier in order since reset.
 * last_byte_beat is the position, in the carrier's sequence as popped (marker
 * entries included), of the beat holding the RE's last LLR byte. It returns 0
 * for an index not yet output.
 *
 * REGISTERS
 *
 * The model handles a beat completely when it is accepted. CNT_SAT, CNT_RANK,
 * CNT_CAP and causes 2 to 4 therefore count REs when the model outputs them,
 * and equal the hardware's once it has drained. A read returns the state
 * before the beats of its own cycle only when it is called ahead of them, as
 * the testbench does. Framing errors and causes 5 and 6 are counted at the
 * beat, so a read in the cycle after it sees them a cycle before the hardware
 * shows them. ABORT always reads 0, because the hardware's abort time is not
 * visible at this level. A header that closes out queued descriptors takes
 * them off the queue and counts every close-out at once, while the hardware
 * takes them one at a time, so QUEUE, the full rule and CNT_FRAMING can
 * differ during such a close-out, and an abort during it can leave
 * CNT_FRAMING below the model's.
 *
 * DPI (tbr_model_dpi.c), in SystemVerilog:
 *
 *   import "DPI-C" function chandle tbr_dpi_model_new(input int small);
 *   import "DPI-C" function void tbr_dpi_model_free(input chandle m);
 *   import "DPI-C" function void tbr_dpi_model_reset(input chandle m);
 *   import "DPI-C" function int tbr_dpi_model_apb_write(input chandle m,
 *       input int addr, input int data, input int strb);
 *   import "DPI-C" function int tbr_dpi_model_apb_read(input chandle m,
 *       input int addr, output int rdata);
 *   import "DPI-C" function void tbr_dpi_model_in_beat(input chandle m,
 *       input bit [255:0] tdata, input int tlast, input int tuser);
 *   import "DPI-C" function void tbr_dpi_model_clock(input chandle m);
 *   import "DPI-C" function int tbr_dpi_model_irq(input chandle m);
 *   import "DPI-C" function int tbr_dpi_model_out_pending(input chandle m,
 *       input int carrier);
 *   import "DPI-C" function int tbr_dpi_model_out_pop(input chandle m,
 *       input int carrier, output bit [255:0] tdata, output int tkeep,
 *       output int tlast, output int tuser);
 *   import "DPI-C" function int tbr_dpi_model_re_flags(input chandle m,
 *       input int carrier, input int index, output int sat,
 *       output int rank_first, output int cap_hit, output int last_byte_beat);
 *
 * Unit benches, one record in and one out. The records are passed as 2-state
 * vectors of $bits of the tbr_pkg type, because a logic struct would arrive
 * as svLogicVecVal:
 *
 *   import "DPI-C" function void tbr_dpi_qr(input int small,
 *       input bit [$bits(grp_rec_t)-1:0] grp,
 *       output bit [$bits(qr_rec_t)-1:0] qr);
 *   import "DPI-C" function void tbr_dpi_search(input int small,
 *       input bit [$bits(search_t)-1:0] job,
 *       output bit [$bits(result_t)-1:0] res);
 *   import "DPI-C" function void tbr_dpi_llr(input int small,
 *       input bit [$bits(result_t)-1:0] res,
 *       output bit [$bits(llr_rec_t)-1:0] llr);
 */

#ifdef __cplusplus
}
#endif

#endif
