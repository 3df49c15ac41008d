-f rtl/common/checkers/checkers.f
-f rtl/ingest/ingest_checkers.f
-f rtl/dfe/dfe_checkers.f
-f rtl/mitig/mitig_checkers.f
-f rtl/ring/ring_checkers.f
-f rtl/regs/regs_checkers.f
-f rtl/dma/dma_checkers.f
-f rtl/cmdq/cmdq_checkers.f
-f rtl/sched/sched_checkers.f
-f rtl/codemem/codemem_checkers.f
-f rtl/replica/replica_checkers.f
-f rtl/corr/corr_checkers.f
-f rtl/loop/loop_checkers.f
-f rtl/acq/acq_checkers.f
-f rtl/time/time_checkers.f
