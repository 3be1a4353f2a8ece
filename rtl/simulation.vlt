`verilator_config

// TRACKER ENTRIES
// Keep each entry its own class. Inlined into the tracker, every entry copies its
// logic into one function set, and the compiler then spends most of a build on it.
no_inline -module "dmsc_tracker_entry"
