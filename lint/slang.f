// ============================================================================
// lint/slang.f : slang options and lint waivers with their reasons
// ============================================================================
-I rtl
--error-limit=50
