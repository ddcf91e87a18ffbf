// slang settings for lint
//
// Every warning fails lint. A waiver is a -Wno-<name> line below, with the
// reason above it.
-Werror
