-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/sp/sp.f
-f ${HWK_ROOT}/rtl/code/code.f
-f ${HWK_ROOT}/rtl/corr/corr.f
-f ${HWK_ROOT}/rtl/sched/sched.f
-f ${HWK_ROOT}/rtl/disc/disc.f
-f ${HWK_ROOT}/rtl/loop/loop.f
-f ${HWK_ROOT}/rtl/lock/lock.f
-f ${HWK_ROOT}/rtl/be/be.f
-f ${HWK_ROOT}/rtl/meas/meas.f
-f ${HWK_ROOT}/rtl/dma/dma.f
-f ${HWK_ROOT}/rtl/regs/regs.f
-f ${HWK_ROOT}/rtl/fft/fft.f
-f ${HWK_ROOT}/rtl/snap/snap.f
-f ${HWK_ROOT}/rtl/acq/acq.f
${HWK_ROOT}/rtl/top/hwk_top.sv
