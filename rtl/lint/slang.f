// Lint waivers, each with its reason

// Widths follow the build parameters, so a cast that is needed in one build
// casts to the same type in another
-Wno-useless-cast
