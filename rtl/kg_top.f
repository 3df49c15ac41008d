-f rtl/common/common.f
-f rtl/ingest/ingest.f
-f rtl/dfe/dfe.f
-f rtl/mitig/mitig.f
-f rtl/ring/ring.f
-f rtl/regs/regs.f
-f rtl/dma/dma.f
-f rtl/cmdq/cmdq.f
-f rtl/sched/sched.f
-f rtl/codemem/codemem.f
-f rtl/replica/replica.f
-f rtl/corr/corr.f
-f rtl/loop/loop.f
-f rtl/acq/acq.f
-f rtl/time/time.f
rtl/top/kg_load_select.sv
rtl/top/kg_top.sv
