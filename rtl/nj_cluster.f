-F pkg/pkg.f
-F common/common.f
-F tech/tech.f
-F axi/axi.f
-F tcdm/tcdm.f
-F fetch/fetch.f
-F core/core.f
-F fpss/fpss.f
-F stream/stream.f
-F ctrl/ctrl.f
-F power/power.f
-F debug/debug.f
-F top/core_complex.f
-F top/top.f
