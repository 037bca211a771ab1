#!/usr/bin/env bash
# Equivalence proofs of the surviving mutants; run from the repository root
set -euo pipefail
prove=dv/mutants/eqy/prove.sh

bash $prove m007 harness_fcx.sv "rtl/common/rdg_pkg.sv rtl/icrd/rdg_icrd_pkg.sv rtl/common/rdg_popcount.sv rtl/common/rdg_secded_enc.sv rtl/common/rdg_secded_dec.sv rtl/hdr_rx/rdg_slot_timer.sv rtl/fcx/rdg_fcx.sv" 'u_timer.*' '*phase*' '*aligned*' '*records_o*' 'records' '*receive*' '*send*'
SAT=off MATCH='*_q' bash $prove m023 harness_mcam.sv "rtl/common/rdg_pkg.sv rtl/mcam/rdg_mcam_pkg.sv rtl/common/rdg_find_first.sv rtl/common/rdg_popcount.sv rtl/hdr_rx/rdg_slot_timer.sv rtl/mcam/rdg_mcam_row.sv rtl/mcam/rdg_mcam_last.sv rtl/mcam/rdg_mcam_reinit.sv rtl/mcam/rdg_mcam_occupancy.sv rtl/mcam/rdg_mcam.sv" 'u_timer.*' '*phase*' '*aligned*' '*free_valid*' '*multicast*' '*u_row.arrival_i' '*scan_i'
TOP=rdg_slot_timer bash $prove m077 - "rtl/common/rdg_pkg.sv rtl/hdr_rx/rdg_slot_timer.sv"
# The register block in whole takes eqy past its time limit. m087 changes rdg_csr.sv alone,
# and its six parts come from the same files on both sides, so they stay black boxes whose
# inputs the proof compares.
TOP=rdg_csr BLACKBOX="rdg_csr_config rdg_csr_events rdg_csr_drain rdg_csr_shadow rdg_csr_shape rdg_csr_mark" bash $prove m087 - "rtl/common/rdg_pkg.sv rtl/icrd/rdg_icrd_pkg.sv rtl/csr/rdg_csr_pkg.sv rtl/common/rdg_find_first.sv rtl/common/rdg_popcount.sv rtl/csr/rdg_csr_counter.sv rtl/csr/rdg_csr_counters.sv rtl/csr/rdg_csr_shadow.sv rtl/csr/rdg_csr_shape.sv rtl/csr/rdg_csr_mark.sv rtl/csr/rdg_csr_config.sv rtl/csr/rdg_csr_events.sv rtl/csr/rdg_csr_drain.sv rtl/csr/rdg_csr.sv"
# With sharing the whole bank makes some 28,000 partitions, far past the time limit. m030
# changes rdg_qm_bank.sv alone, so it is proven on that module with its four parts, from the
# same files on both sides, as black boxes. The phases are then free inputs.
TOP=rdg_qm_bank BLACKBOX="rdg_ucam rdg_qm_memories rdg_qm_report rdg_qm_share" bash $prove m030 - "rtl/common/rdg_pkg.sv rtl/common/rdg_secded_enc.sv rtl/common/rdg_secded_dec.sv rtl/common/rdg_ram_1r1w.sv formal/common/rdg_regfile_model.sv rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeregfile_64x64.sv rtl/macros/fakeregfile_32x46.sv rtl/qm/rdg_qm_pkg.sv rtl/qm/rdg_ucam.sv rtl/qm/rdg_qm_inject.sv rtl/qm/rdg_qm_report.sv rtl/qm/rdg_qm_mem.sv rtl/qm/rdg_qm_memories.sv rtl/qm/rdg_qm_share.sv rtl/qm/rdg_qm_bank.sv" '*deq_ptr_single_q*' '*deq_ok_q*' '*deq_rewrite*'
# m096 changes one module, so it is proven on that module alone.
TOP=rdg_qm_share bash $prove m096 - "rtl/common/rdg_pkg.sv rtl/qm/rdg_qm_share.sv"
# m116 changes the drained logic of the arbiter alone, so it is proven on that module.
TOP=rdg_oarb_drained bash $prove m116 - "rtl/common/rdg_pkg.sv rtl/oarb/rdg_oarb_drained.sv"
