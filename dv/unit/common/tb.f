// Common-cell testbenches: the shared package, and the common cells found by module name in
// rtl/common/ (one module per file, named after it). Each test in dv/tests.list adds its own
// testbench file. Paths are relative to the repository root.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
-f rtl/pkg/pkg.f
-y rtl/common
