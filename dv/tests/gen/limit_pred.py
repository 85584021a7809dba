# Case files for limits and predicates
from cases import *
N255=b'n'*255
# Names of 255 and 256 bytes
case('limit_name_255_element','Element name of 255 bytes in a query, start and end tag',
     ['/'+'n'*255, '//'+'n'*255+'/c'], [('doc',b'<'+N255+b'><c/></'+N255+b'>')], 'OK 0 1')
case('limit_name_256_start','Start-tag name of 256 bytes, at its 256th byte',
     [], [('doc',b'<'+b'n'*256+b'/>')], 'OVERFLOW NAMELEN 256')
d=b'<'+N255+b'></'+b'n'*256+b'>'
case('limit_name_256_end','End-tag name of 256 bytes after a start tag of 255: NAMELEN before MISMATCH',
     [], [('doc',d)], 'OVERFLOW NAMELEN %d'%(1+255+1+2+255))
case('limit_name_255_attribute','Attribute name of 255 bytes in a predicate',
     ["/a[@"+'m'*255+"='v']"], [('doc',b"<a "+b'm'*255+b"='v'/>")], 'OK 0')
d=b"<a x='1' "+b'm'*256+b"='v'/>"
case('limit_name_256_attribute','Second attribute name of 256 bytes, at its 256th byte',
     [], [('doc',d)], 'OVERFLOW NAMELEN %d'%(9+255))
d=b'<x'+b'\xc3\xa9'*127+b'/>'
case('limit_name_255_multibyte','Element name of 255 bytes made of two-byte characters',
     [], [('doc',d)], 'OK')
d=b'<'+b'\xc3\xa9'*128+b'/>'
case('limit_name_256_multibyte','Name of 256 bytes whose 256th byte ends a two-byte character',
     [], [('doc',d)], 'OVERFLOW NAMELEN 256')
d=b'<'+N255+b'\xff/>'
case('limit_name_256_bad_byte','A 256th name byte that is no UTF-8: the encoding check comes first',
     [], [('doc',d)], 'MALFORMED UTF8 256')
d=b'<'+N255+b'\xe2\x82\xac/>'
case('limit_name_256_in_character','Name whose 256th byte is the first of a three-byte character',
     [], [('doc',d)], 'OVERFLOW NAMELEN 256')
# Nesting
for build,lim in (('large',256),('small',64)):
    q=['//e', '//d//e', '/d/d/d']
    case('limit_depth_%s_exact'%build,'Non-empty element at the nesting limit with an attribute',
         q, [('rep',lim-1,b'<d>'),('doc',b"<e k='1'>x</e>"),('rep',lim-1,b'</d>')], 'OK 0 1 2', build=build)
    case('limit_depth_%s_over'%build,'Non-empty element one level past the limit, at the byte after its name',
         q, [('rep',lim,b'<d>'),('doc',b"<e k='1'>x</e>"),('rep',lim,b'</d>')], 'OVERFLOW DEPTH %d'%(3*lim+2), build=build)
    case('limit_depth_%s_reopen'%build,'The limit reached, left and reached again by a sibling',
         q, [('rep',lim-1,b'<d>'),('doc',b"<e/><e></e><e/>"),('rep',lim-1,b'</d>')], 'OK 0 1 2', build=build)
# Attributes
attrs32=b''.join(b" a%02d=''"%i for i in range(31))+b" a31='v'"
case('limit_attrs_32_predicate','The 32nd attribute satisfies a predicate',
     ["/e[@a31='v']","/e[@a00='']"], [('doc',b'<e'+attrs32+b'/>')], 'OK 0 1')
d=b'<e'+attrs32+b" a00='x'/>"
case('limit_attrs_33_repeated','A 33rd attribute that repeats the first: ATTRS at its first byte comes before DUPATTR',
     [], [('doc',d)], 'OVERFLOW ATTRS %d'%(2+len(attrs32)+1))
d=b'<e'+attrs32+b">t</e><e"+attrs32+b"/>"
case('limit_attrs_32_twice','Two start tags of 32 attributes each, so the count restarts per tag',
     [], [('doc',b'<r>'+d+b'</r>')], 'OK')
# DOC_LIMIT
case('limit_doclen_1_exact','DOC_LIMIT of 1 and a one-byte document that has no root',
     [], [('doc',b'<')], 'MALFORMED EOF 1', limit=1)
case('limit_doclen_1_over','DOC_LIMIT of 1 and a two-byte document',
     [], [('doc',b'<a/>')], 'OVERFLOW DOCLEN 1', limit=1)
d=b'<a>x</a>'
case('limit_doclen_exact','Document exactly DOC_LIMIT long',
     ['/a'], [('doc',d)], 'OK 0', limit=len(d))
case('limit_doclen_over','Document one byte past DOC_LIMIT, in trailing white space',
     ['/a'], [('doc',d+b' ')], 'OVERFLOW DOCLEN %d'%len(d), limit=len(d))
d=b'<a>\xe2\x82\xac</a>'
case('limit_doclen_in_character_2','DOC_LIMIT falls on the second byte of a three-byte character',
     ['/a'], [('doc',d)], 'OVERFLOW DOCLEN 4', limit=4)
case('limit_doclen_in_character_3','DOC_LIMIT falls on the third byte of a three-byte character',
     ['/a'], [('doc',d)], 'OVERFLOW DOCLEN 5', limit=5)
case('limit_doclen_cut_character','A document of DOC_LIMIT bytes ends inside a character',
     ['/a'], [('doc',b'<a>\xe2\x82')], 'MALFORMED EOF 5', limit=5)
case('limit_doclen_in_name','DOC_LIMIT falls inside a start-tag name',
     ['/a'], [('doc',b'<abcdef/>')], 'OVERFLOW DOCLEN 3', limit=3)
case('limit_doclen_in_end_name','DOC_LIMIT falls inside an end-tag name that would mismatch',
     ['/a'], [('doc',b'<abc></abd>')], 'OVERFLOW DOCLEN 8', limit=8)
case('limit_doclen_at_mismatch','DOC_LIMIT falls on the byte that would end a mismatching name',
     ['/a'], [('doc',b'<abc></abd>')], 'OVERFLOW DOCLEN 10', limit=10)
case('limit_doclen_in_reference','DOC_LIMIT falls inside a bad reference, judged only at its ;',
     ['/a'], [('doc',b'<a>&bogus;</a>')], 'OVERFLOW DOCLEN 6', limit=6)

# Predicates and references
pq=["//Amt[@Ccy='EUR']", "//Amt"]
case('pred_ccy_hex','Hexadecimal reference in the value',pq,[('doc',b'<Doc><Amt Ccy="&#x45;UR">1</Amt></Doc>')],'OK 0 1')
case('pred_ccy_decimal','Decimal reference in the value',pq,[('doc',b'<Doc><Amt Ccy="&#69;UR">1</Amt></Doc>')],'OK 0 1')
case('pred_ccy_zeros','Leading zeros and every letter referenced',pq,[('doc',b"<Doc><Amt Ccy='&#x0045;&#085;&#x52;'/></Doc>")],'OK 0 1')
case('pred_ccy_longer','Decoded value one letter longer',pq,[('doc',b'<Doc><Amt Ccy="&#x45;URO"/></Doc>')],'OK 1')
case('pred_ccy_lower','Decoded value in another case',pq,[('doc',b'<Doc><Amt Ccy="&#x65;ur"/></Doc>')],'OK 1')
v32='&'*8+'x'*24
q=["/a[@v='%s']"%v32, "/a[@v='%s']"%('y'*32), "/a[@w='%s']"%('\\xE2\\x82\\xAC'*10+'ab')]
case('pred_decoded_32','Raw value of 64 bytes whose decoded form is exactly 32',q,
     [('doc',b"<a v='"+b'&amp;'*8+b'x'*24+b"'/>")],'OK 0')
case('pred_decoded_33','Decoded value of 33 bytes satisfies no predicate, even with the first 32 equal',q,
     [('doc',b"<a v='"+b'&amp;'*8+b'x'*25+b"'/>")],'OK')
case('pred_decoded_32_plain','Literal value of exactly 32 bytes',q,[('doc',b"<a v='"+b'y'*32+b"'/>")],'OK 1')
case('pred_decoded_33_plain','Literal value of 33 bytes',q,[('doc',b"<a v='"+b'y'*33+b"'/>")],'OK')
case('pred_decoded_multibyte','Ten euro signs by reference and two letters: 80 raw bytes, 32 decoded',q,
     [('doc',b"<a w=\""+b'&#x20AC;'*10+b"ab\"/>")],'OK 2')
case('pred_decoded_multibyte_mixed','Euro signs literal and by reference',q,
     [('doc',b"<a w='"+b'\xe2\x82\xac&#8364;'*5+b"ab'/>")],'OK 2')
case('pred_decoded_multibyte_33','Ten euro signs and three letters decode to 33 bytes',q,
     [('doc',b"<a w='"+b'&#x20AC;'*10+b"abc'/>")],'OK')
nq=["/a[@t='p q']","/a[@t='p\\tq']","/a[@t='p\\r\\nq']","/a[@t='p \\nq']","/a[@t='p\\r q']","/a[@t='p  q']","/a[@t='p\\rq']"]
case('pred_norm_tab_literal','A literal tab becomes a space',nq,[('doc',b'<a t="p\tq"/>')],'OK 0')
case('pred_norm_tab_reference','A referenced tab is kept',nq,[('doc',b'<a t="p&#9;q"/>')],'OK 1')
case('pred_norm_tab_hex','A referenced tab in hexadecimal is kept',nq,[('doc',b'<a t="p&#x9;q"/>')],'OK 1')
case('pred_norm_crlf_literal','A literal CR LF pair becomes one space',nq,[('doc',b'<a t="p\r\nq"/>')],'OK 0')
case('pred_norm_crlf_reference','A referenced CR LF pair is kept',nq,[('doc',b'<a t="p&#13;&#10;q"/>')],'OK 2')
case('pred_norm_cr_literal_lf_reference','A literal CR and a referenced LF',nq,[('doc',b'<a t="p\r&#10;q"/>')],'OK 3')
case('pred_norm_cr_reference_lf_literal','A referenced CR and a literal LF',nq,[('doc',b'<a t="p&#13;\nq"/>')],'OK 4')
case('pred_norm_lf_cr_literal','A literal LF CR pair becomes two spaces',nq,[('doc',b'<a t="p\n\rq"/>')],'OK 5')
case('pred_norm_cr_cr_lf','A literal CR CR LF becomes two spaces',nq,[('doc',b'<a t="p\r\r\nq"/>')],'OK 5')
case('pred_norm_cr_reference','A referenced CR alone is kept',nq,[('doc',b'<a t="p&#xD;q"/>')],'OK 6')
case('pred_norm_space_kept','Spaces are not collapsed in CDATA attributes',nq,[('doc',b'<a t="p  q"/>')],'OK 5')
sq=["/a/*[@k='v']","//*[@k='v']","/a//*[@k='v']/c","//b[@k='v']","/a[@k='1']/b/c[@k='2']","/a/b[@k='v']/c","//a//b[@k='v']//c[@k='2']","/*[@k='1']//*[@k='2']"]
case('pred_steps_wildcard','Predicates on wildcard steps, after //, on the last and on a middle step',sq,
     [('doc',b"<a k='1'><b k='v'><c k='2'/></b></a>")],'OK 0 1 2 3 4 5 6 7')
case('pred_steps_wildcard_miss','The same with the middle predicate failing',sq,
     [('doc',b"<a k='1'><b k='w'><c k='2'/></b></a>")],'OK 4 7')
case('pred_steps_deep','Predicated steps after // over a deeper document',sq,
     [('doc',b"<a k='0'><x><b k='v'><y k='v'><c k='2'/></y></b></x></a>")],'OK 1 2 3 6')
