-F ../../../dv/assert/core/assert.f
-F ../../../dv/assert/debug/assert.f
