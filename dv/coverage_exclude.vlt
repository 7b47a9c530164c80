// =============================================================================
// coverage_exclude.vlt : RTL lines left out of make coverage
// =============================================================================
`verilator_config
