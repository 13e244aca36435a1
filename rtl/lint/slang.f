// Warning options for slang on the shipped builds, each with its reason

// The RAM wrappers extend addresses to a width set by their parameters, which
// equals the port width for some sizes
-Wno-useless-cast
