# Case files for the design review cases
from cases import *
# R1
case('r1_wild_pair','Own and copied unpredicated wildcard children of one state',['/a/*','/a//*'],[('doc',b'<a><b/></a>')],'OK 0 1')
case('r1_wild_pair_pred','The same pair with a predicate on the wildcard, which the element does not satisfy',
     ["/a/*[@k='v']","/a//*[@k='v']"],[('doc',b'<a><b/></a>')],'OK')
case('r1_wild_pair_pred_match','The predicated pair on an element that satisfies it',
     ["/a/*[@k='v']","/a//*[@k='v']"],[('doc',b"<a><b k='v'/></a>")],'OK 0 1')
case('r1_wild_pair_mixed','Predicated and unpredicated pairs together, one level deeper',
     ['/a/*',"/a/*[@k='v']",'/a//*',"/a//*[@k='v']"],[('doc',b"<a><b><c k='v'/></b></a>")],'OK 0 2 3')
# R2
q=['//a//b','//a//a','//a//a//b']
case('r2_deep_a','//a//b on two nested a',q,[('doc',b'<a><a><b/></a></a>')],'OK 0 1 2')
case('r2_deep_a_eight','//a//b under eight nested a',q,[('rep',8,b'<a>'),('doc',b'<b/>'),('rep',8,b'</a>')],'OK 0 1 2')
case('r2_deep_a_one','//a//b under one a',q,[('doc',b'<a><b/></a>')],'OK 0')
case('r2_deep_a_siblings','Nested a with b at several levels and siblings between',q,
     [('doc',b'<a><b/><a><c/><b/><a><b/></a></a><b/></a>')],'OK 0 1 2')
# R3
ccys=['EUR','USD','GBP','JPY','CHF','SEK']
q=["//IntrBkSttlmAmt[@Ccy='%s']"%c for c in ccys]+['//IntrBkSttlmAmt']
def pay(ccy_list):
    b=b'<Document><FIToFICstmrCdtTrf>'
    for c in ccy_list:
        b+=b'<CdtTrfTxInf><IntrBkSttlmAmt Ccy="'+c+b'">100.00</IntrBkSttlmAmt></CdtTrfTxInf>'
    return b+b'</FIToFICstmrCdtTrf></Document>'
docs=[([b'EUR'],'OK 0 6'),([b'USD',b'GBP'],'OK 1 2 6'),([b'JPY',b'CHF',b'SEK',b'EUR'],'OK 0 3 4 5 6'),
      ([b'NOK'],'OK 6'),([b'&#x45;UR',b'US&#68;'],'OK 0 1 6'),([b'EUR',b'USD',b'GBP',b'JPY',b'CHF',b'SEK'],'OK 0 1 2 3 4 5 6'),
      ([b'eur',b'EURO',b' EUR'],'OK 6')]
for i,(c,e) in enumerate(docs):
    case('r3_currency' if i==0 else 'r3_currency_%d'%(i+1),'Six predicates and one bare query on one key, document %d'%(i+1),q,[('doc',pay(c))],e)
case('r3_currency_8','Six predicates on one key, no amount element at all',q,[('doc',b'<Document><Amt Ccy="EUR"/></Document>')],'OK')
# R8
codes=[]
for a in 'ABCDEFGHIJ':
    for b in 'ABCDEFGHIJKLMNOPQR':
        codes.append(a+b+'X')
codes=codes[:180]
q=["//IntrBkSttlmAmt[@Ccy='%s']"%c for c in codes]
def amts(cs, extra=b''):
    return b'<Document>'+b''.join(b"<IntrBkSttlmAmt Ccy='"+c.encode()+b"'"+extra+b">1</IntrBkSttlmAmt>" for c in cs)+b'</Document>'
case('r8_180_pred','180 predicated queries on one key load and match',q,[('doc',amts([codes[0],codes[90],codes[179]]))],'OK 0 90 179')
case('r8_180_pred_all','Every one of the 180 values in one document',q,[('doc',amts(codes))],'OK '+' '.join(str(i) for i in range(180)))
case('r8_180_pred_none','Values near the 180 but none equal',q,[('doc',amts(['AAY','AA','AAXX','aax']))],'OK')
case('r8_180_pred_nested','Nested amounts reached through the descendant state',q,
     [('doc',b"<Document><IntrBkSttlmAmt Ccy='JRX'><IntrBkSttlmAmt Ccy='BBX'><x><IntrBkSttlmAmt Ccy='JRX'/></x></IntrBkSttlmAmt></IntrBkSttlmAmt></Document>")],
     'OK %d %d'%(codes.index('BBX'),codes.index('JRX')))
# R9
case('r9_order','Repeated attribute, at the byte after the second name',[],[('doc',b"<a b='1' b='2'></a>")],'MALFORMED DUPATTR 10')
case('r9_order_mismatch_utf8','End-tag name cut by a byte that is no UTF-8: no MISMATCH',[],[('doc',b'<abc></abd\xff>')],'MALFORMED UTF8 10')
case('r9_order_mismatch_space','MISMATCH at the space comes before the SYNTAX error after it',[],[('doc',b'<abc></abd x>')],'MALFORMED MISMATCH 10')
case('r9_order_mismatch_char','End-tag name cut by a control byte: CHAR, no MISMATCH',[],[('doc',b'<abc></abd\x01>')],'MALFORMED CHAR 10')
case('r9_order_mismatch_eof','End-tag name cut by the end of the document: EOF, no MISMATCH',[],[('doc',b'<abc></abd')],'MALFORMED EOF 10')
case('r9_order_mismatch_lt','End-tag name cut by <, which is no legal delimiter: SYNTAX, no MISMATCH',[],[('doc',b'<abc></abd<x/>')],'MALFORMED SYNTAX 10')
case('r9_order_dupattr_lt','DUPATTR before the < inside the repeated attribute value',[],[('doc',b"<a b='1' b='<'/>")],'MALFORMED DUPATTR 10')
case('r9_order_dupattr_char','Repeated name cut by a control byte: CHAR, no DUPATTR',[],[('doc',b"<a b='1' b\x01='2'/>")],'MALFORMED CHAR 10')
case('r9_order_dupattr_eof','Repeated name cut by the end: EOF',[],[('doc',b"<a b='1' b")],'MALFORMED EOF 10')
case('r9_order_dupattr_utf8','Repeated name continued by a bad byte: UTF8, no DUPATTR',[],[('doc',b"<a b='1' b\xc0='2'/>")],'MALFORMED UTF8 10')
case('r9_order_dupattr_missing_eq','DUPATTR at a space where a missing = follows',[],[('doc',b"<a b='1' b '2'/>")],'MALFORMED DUPATTR 10')
case('r9_order_dupattr_namelen','A repeated attribute name of 256 bytes: NAMELEN at its 256th byte',[],
     [('doc',b"<a "+b'b'*255+b"='1' "+b'b'*256+b"='2'/>")],'OVERFLOW NAMELEN %d'%(3+255+5+255))
case('r9_order_utf8_control','A control byte that cannot continue a UTF-8 sequence is UTF8',[],[('doc',b'<a>\xc3\x01</a>')],'MALFORMED UTF8 4')
case('r9_order_refchar_cdend','REFCHAR at its ; before a later ]]>',[],[('doc',b'<a>&#1;]]></a>')],'MALFORMED REFCHAR 6')
case('r9_order_refname_char','A control byte inside an entity name: CHAR before REFSYNTAX',[],[('doc',b'<a>&am\x01p;</a>')],'MALFORMED CHAR 6')
case('r9_order_doclen_utf8','DOCLEN and a bad byte at one offset',[],[('doc',b'<a>\xff</a>')],'OVERFLOW DOCLEN 3',limit=3)
for build,lim in (('small',64),('large',256)):
    case('r9_order_depth_dupattr_%s'%build,'DEPTH at the end of the name before a repeated attribute',[],
         [('rep',lim,b'<d>'),('doc',b"<e b='1' b='2'/>")],'OVERFLOW DEPTH %d'%(3*lim+2),build=build)
    case('r9_order_depth_namelen_%s'%build,'A name of 256 bytes one level past the limit: NAMELEN, the name never ends',[],
         [('rep',lim,b'<d>'),('doc',b'<'+b'e'*256+b'/>')],'OVERFLOW NAMELEN %d'%(3*lim+256),build=build)
    case('r9_order_depth_mismatch_%s'%build,'A mismatching end tag at the limit',[],
         [('rep',lim,b'<d>'),('doc',b'</e>')],'MALFORMED MISMATCH %d'%(3*lim+3),build=build)
# R10
P1=b'collisionnamewithmanylettersforflips'
P2=b'CollISIOnNAmEWIthmANyLETTeRsforfLips'
d=b'<Doc><'+P1+b'>x</'+P2+b'></Doc>'
off=5+1+len(P1)+1+1+2+len(P2)
case('r10_crc_pair_unknown','Crafted pair of unknown names with equal length and CRC-32C pass as equal',['/Doc'],[('doc',d)],'OK 0')
case('r10_crc_pair_known','The first name of the pair known, the second unknown: MISMATCH',['/Doc','/Doc/'+P1.decode()],[('doc',d)],'MALFORMED MISMATCH %d'%off)
case('r10_crc_pair_both_known','Both names of the pair known, with one hash bucket and tag: MISMATCH',['/Doc','/Doc/'+P1.decode(),'//'+P2.decode()],[('doc',d)],'MALFORMED MISMATCH %d'%off)
d2=b'<Doc><'+P2+b'>x</'+P2+b'><'+P1+b'/></Doc>'
case('r10_crc_pair_both_known_ok','Both names known and each closed by its own name',['/Doc','/Doc/'+P1.decode(),'//'+P2.decode()],[('doc',d2)],'OK 0 1 2')
d3=b'<Doc><'+P2+b'>x</'+P1+b'></Doc>'
case('r10_crc_pair_known_reversed','Unknown start name, known end name: MISMATCH',['/Doc','/Doc/'+P1.decode()],[('doc',d3)],'MALFORMED MISMATCH %d'%off)
# S1
q=['//c','/a','//x']
case('s1_credit_leak','MISMATCH followed by far more start tags than there are credits',q,[('doc',b'<a></b>'),('rep',64,b'<c/>'),('rep',64,b'<c><c/></c>')],'MALFORMED MISMATCH 6')
case('s1_credit_leak_next','The next document after the credit test',q,[('doc',b'<a><c/></a>')],'OK 0 1')
case('s1_credit_leak_reference','Start tags after a bad entity name',q,[('doc',b'<a>&bogus;'),('rep',64,b'<c/>'),('doc',b'</a>')],'MALFORMED REFNAME 9')
case('s1_credit_leak_syntax','Start tags after a lexer SYNTAX error',q,[('doc',b'<a><<c/>'),('rep',64,b'<c/>'),('doc',b'</a>')],'MALFORMED SYNTAX 4')
case('s1_credit_leak_utf8','Start tags after a bad byte in text',q,[('doc',b'<a>\xff'),('rep',64,b'<c/>'),('doc',b'</a>')],'MALFORMED UTF8 3')
case('s1_credit_leak_dupattr','Start tags after a repeated attribute',q,[('doc',b"<a b='1' b='2'>"),('rep',64,b'<c/>'),('doc',b'</a>')],'MALFORMED DUPATTR 10')
case('s1_credit_leak_cdata','<x inside CDATA and comments starts no element',q,[('doc',b'<a><![CDATA['),('rep',40,b'<x'),('doc',b']]><!--'),('rep',40,b'<x '),('doc',b'--><c/></a>')],'OK 0 1')
case('s1_credit_leak_pi','<x inside a processing instruction starts no element',q,[('doc',b'<a><?pi '),('rep',40,b'<x'),('doc',b'?>'),('rep',20,b'<c/>'),('doc',b'</a>')],'OK 0 1')
case('s1_credit_leak_z_last','A good document after every credit test',q,[('doc',b'<a><x/>'),('rep',30,b'<c></c>'),('doc',b'</a>')],'OK 0 1 2')
# R16
q=['/Document/CstmrCdtTrfInitn/PmtInf/CdtTrfTxInf/RmtInf/Strd/CdtrRefInf/Ref','//Ref','//Strd//Ref',
   '//CdtTrfTxInf//*','/Document//RmtInf','//CdtrRefInf/Ref','//PmtInf//Ref','/Document/CstmrCdtTrfInitn/PmtInf/PmtInfId']
head=(b'<Document><CstmrCdtTrfInitn><PmtInf><PmtInfId>P1</PmtInfId><CdtTrfTxInf><Amt Ccy="EUR">1.00</Amt>')
tail=(b'<RmtInf><Strd><CdtrRefInf><Ref>RF18</Ref></CdtrRefInf></Strd></RmtInf>'
      b'</CdtTrfTxInf></PmtInf></CstmrCdtTrfInitn></Document>')
case('r16_nested_ending','Four nested start tags in the last bytes of a credit transfer, header within 48 cycles',
     q,[('doc',head+tail)],'OK 0 1 2 3 4 5 6 7',build='large',latency=48)
q=["/r[@a%d='1']//c"%j for j in range(20)]+["/*[@a%d='1']/c"%j for j in range(20)]+['//p/q','/r/p/q']
root=b'<r'+b''.join(b" a%d='1'"%j for j in range(20))+b'>'
case('r16_backlog_ending','A two-level ending after 200 start tags of 42 parent states each, header within 48 cycles',
     q,[('doc',root),('rep',200,b'<c/>'),('doc',b'<p><q/></p></r>')],'OK '+' '.join(str(i) for i in range(42)),
     build='large',latency=48)
# R19
q=['//a'*k for k in range(1,17)]+['//a/*','//c','/r/b']
case('r19_segments','Sixteen //a steps over 250 nested a: segments of 33 states below level 16 stay within the entries',
     q,[('doc',b'<r>'),('rep',250,b'<a>'),('doc',b'<c/>'),('rep',250,b'</a>'),('doc',b'<b/></r>')],
     'OK '+' '.join(str(i) for i in range(19)),build='large')
