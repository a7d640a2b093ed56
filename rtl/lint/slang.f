// ============================================================================
// slang.f : slang lint waivers with their reasons
// ============================================================================
